[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS tks_pkg.sv tks_motion_track.sv tks_motion_track_formal.sv --top tks_motion_track_formal -G SAMPLE_W=24
prep -top tks_motion_track_formal

[files]
rtl/scu/tks_pkg.sv
rtl/scu/tks_motion_track.sv
rtl/common/tks_assert.svh
formal/scu/tks_motion_track_formal.sv
