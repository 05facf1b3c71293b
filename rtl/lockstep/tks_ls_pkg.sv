// ============================================================================
// tks_ls_pkg.sv : lockstep checker types, register map and codes
// ============================================================================

package tks_ls_pkg;

  // ==========================================================================
  // Widths and limits
  // ==========================================================================

  localparam int unsigned AddrW = 32;
  localparam int unsigned DataW = 32;
  localparam int unsigned BeW = 4;
  localparam int unsigned IndexW = 6;
  localparam int unsigned CheckW = 7;
  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned WordAddrW = AddrW - 2;

  localparam int unsigned SkewMax = 4;
  localparam int unsigned QueueDepthMax = 16;
  localparam int unsigned MaxBeatsMax = 8;
  localparam int unsigned MemWindowsMax = 8;
  localparam int unsigned MaxOutstandingMax = 8;
  localparam int unsigned SideWMax = 32;

  localparam int unsigned RetryLimitW = 8;
  localparam int unsigned RetryWindowW = 16;
  localparam int unsigned BusTimeoutW = 24;
  localparam int unsigned CountW = 32;
  localparam int unsigned BitIndexW = 7;

  // ==========================================================================
  // Compared groups
  // ==========================================================================

  typedef enum logic [1:0] {
    GroupFetch  = 2'd0,
    GroupData   = 2'd1,
    GroupRetire = 2'd2,
    GroupAux    = 2'd3
  } group_e;

  localparam int unsigned NumGroups = 4;

  // Payload bits are numbered from the last field up, and the valid bit
  // sits above the payload of every group.
  typedef struct packed {
    logic             valid;
    logic [AddrW-1:0] addr;
  } fetch_req_t;

  typedef struct packed {
    logic             valid;
    logic             write;
    logic [BeW-1:0]   be;
    logic [DataW-1:0] wdata;
    logic [AddrW-1:0] addr;
  } data_req_t;

  typedef struct packed {
    logic              valid;
    logic access;
    logic              last;
    logic              we;
    logic [IndexW-1:0] index;
    logic [AddrW-1:0]  next_pc;
    logic [DataW-1:0]  data;
  } retire_t;

  localparam int unsigned FetchPayloadW = $bits(fetch_req_t) - 1;
  localparam int unsigned DataPayloadW = $bits(data_req_t) - 1;
  localparam int unsigned RetirePayloadW = $bits(retire_t) - 1;

  // Response to a core, on either bus
  typedef struct packed {
    logic             valid;
    logic             error;
    logic [DataW-1:0] data;
  } rsp_t;

  // State write to both cores during a restore
  typedef struct packed {
    logic              valid;
    logic [IndexW-1:0] index;
    logic [DataW-1:0]  data;
  } restore_t;

  // ==========================================================================
  // Recovery, causes and self-test
  // ==========================================================================

  typedef enum logic [2:0] {
    StepStart   = 3'd0,
    StepRun     = 3'd1,
    StepFlush   = 3'd2,
    StepDrain   = 3'd3,
    StepRestore = 3'd4,
    StepRestart = 3'd5,
    StepFatal   = 3'd6
  } step_e;

  typedef enum logic [3:0] {
    FatalNone       = 4'd0,
    FatalCompare    = 4'd1,
    FatalSelftest   = 4'd2,
    FatalQueue      = 4'd3,
    FatalDeviceRead = 4'd4,
    FatalCheckpoint = 4'd5,
    FatalPermanent  = 4'd6,
    FatalTimeout    = 4'd7,
    FatalMismatch   = 4'd8
  } fatal_e;

  typedef enum logic [1:0] {
    SelftestIdle    = 2'd0,
    SelftestRunning = 2'd1,
    SelftestPass    = 2'd2,
    SelftestFail    = 2'd3
  } selftest_e;

  // Sticky events, in the bit order of CAUSE[7:0]
  typedef struct packed {
    logic                 bus_error;
    logic                 parity;
    logic                 corrected;
    logic                 rollback;
    logic [NumGroups-1:0] mismatch;
  } event_t;

  localparam int unsigned EventW = $bits(event_t);

  // Fatal requests from the units, one bit per cause, lowest code first
  typedef struct packed {
    logic timeout;
    logic permanent;
    logic checkpoint;
    logic device_read;
    logic queue_parity;
    logic selftest;
    logic compare;
  } fatal_req_t;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    logic                    rollback_en;
    logic [RetryLimitW-1:0]  retry_limit;
    logic [RetryWindowW-1:0] retry_window;
    logic [BusTimeoutW-1:0]  bus_timeout;
  } recovery_cfg_t;

  typedef struct packed {
    logic                 enable;
    logic [WordAddrW-1:0] base;
    logic [WordAddrW-1:0] mask;
  } mem_window_t;

  typedef struct packed {
    logic                 core;
    group_e               group;
    logic [BitIndexW-1:0] bit_index;
  } inject_t;

  // Counters read through the register file
  typedef struct packed {
    logic [CountW-1:0] rollbacks;
    logic [CountW-1:0] mismatches;
    logic [CountW-1:0] corrected;
    logic [CountW-1:0] instructions;
  } counters_t;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegHwcfg0 = 12'h004;
  localparam logic [ApbAddrW-1:0] RegHwcfg1 = 12'h008;
  localparam logic [ApbAddrW-1:0] RegHwcfg2 = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h010;
  localparam logic [ApbAddrW-1:0] RegLock = 12'h014;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] RegCause = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegRetry = 12'h020;
  localparam logic [ApbAddrW-1:0] RegBusTimeout = 12'h024;
  localparam logic [ApbAddrW-1:0] RegSelftest = 12'h028;
  localparam logic [ApbAddrW-1:0] RegInject = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegCheckpointPc = 12'h030;
  localparam logic [ApbAddrW-1:0] RegMismatchPc = 12'h034;
  localparam logic [ApbAddrW-1:0] RegMismatchGroup = 12'h038;
  localparam logic [ApbAddrW-1:0] RegBusErrAddr = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegCountRollback = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCountMismatch = 12'h044;
  localparam logic [ApbAddrW-1:0] RegCountCorrected = 12'h048;
  localparam logic [ApbAddrW-1:0] RegCountInstr = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegMemBase = 12'h100;
  localparam logic [ApbAddrW-1:0] RegMemMask = 12'h104;
  localparam logic [ApbAddrW-1:0] MemWindowStride = 12'h008;

  localparam logic [DataW-1:0] BlockId = 32'h544B_4C53;

  // Reset values of the writable registers
  localparam logic [RetryLimitW-1:0] RetryLimitReset = 8'd3;
  localparam logic [RetryWindowW-1:0] RetryWindowReset = 16'd256;
  localparam logic [BusTimeoutW-1:0] BusTimeoutReset = 24'd4096;

  // ==========================================================================
  // SECDED (39,32)
  // ==========================================================================

  // Data bit j has the j-th six-bit column of weight two or more, the six
  // check bits have unit columns and bit 38 is the overall parity. The code
  // word is {overall, check[5:0], data[31:0]}.
  function automatic logic [5:0] secded_column(int unsigned j);
    int unsigned found;
    logic [5:0] column;
    found  = 0;
    column = '0;
    for (int unsigned value = 3; value < 64; value++) begin
      if ($countones(value[5:0]) >= 2) begin
        if (found == j) begin
          column = value[5:0];
        end
        found++;
      end
    end
    return column;
  endfunction

  function automatic logic [5:0] secded_syndrome(logic [DataW-1:0] data);
    logic [5:0] syndrome;
    syndrome = '0;
    for (int unsigned j = 0; j < DataW; j++) begin
      if (data[j]) begin
        syndrome ^= secded_column(j);
      end
    end
    return syndrome;
  endfunction

  function automatic logic [CodeW-1:0] secded_encode(logic [DataW-1:0] data);
    logic [5:0] check;
    check = secded_syndrome(data);
    return {^{check, data}, check, data};
  endfunction

  typedef struct packed {
    logic [DataW-1:0] data;
    logic             single_error;
    logic             double_error;
  } secded_result_t;

  function automatic secded_result_t secded_decode(logic [CodeW-1:0] code);
    secded_result_t result;
    logic [5:0] syndrome;
    logic overall;
    syndrome = secded_syndrome(code[DataW-1:0]) ^ code[DataW+:6];
    overall = ^code;
    result.data = code[DataW-1:0];
    result.single_error = overall;
    result.double_error = !overall && (syndrome != '0);
    for (int unsigned j = 0; j < DataW; j++) begin
      if (overall && syndrome == secded_column(j)) begin
        result.data[j] = !code[j];
      end
    end
    return result;
  endfunction

endpackage
