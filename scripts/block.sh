# =============================================================================
# block.sh : top, file list and build parameters of a block
# =============================================================================

# Sourced with $block set. A block whose file list is missing stops the
# calling script, so a check of an absent block can never pass.
case ${block:-} in
  scu)      params=(SAMPLE_W HAS_DIVERSE HAS_CHAL_RESP HAS_ENC1) ;;
  lockstep) params=(SKEW NSTATE QUEUE_DEPTH) ;;
  foc)      params=(ADC_W) ;;
  *)
    echo "$(basename "$0"): unknown block '${block:-}'" >&2
    exit 1
    ;;
esac
top=tks_$block
filelist=rtl/$block/$top.f
if [[ ! -f $filelist ]]; then
  echo "$(basename "$0"): no file list $filelist, the $block block is not in place" >&2
  exit 1
fi

# Parameter options of one build, given as values joined by dashes
build_params() {
  local values index
  IFS=- read -r -a values <<< "$1"
  if ((${#values[@]} != ${#params[@]})); then
    echo "$(basename "$0"): build $1 does not give ${params[*]}" >&2
    exit 1
  fi
  build_names=()
  for index in "${!params[@]}"; do
    build_names+=("${params[index]}=${values[index]}")
  done
}
