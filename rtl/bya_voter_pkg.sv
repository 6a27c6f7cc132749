// ============================================================================
// bya_voter_pkg.sv : shared types and constants of the sensor voter
// ============================================================================

package bya_voter_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned GROUPS_DEFAULT = 4;
  localparam int unsigned GROUPS_MAX = 8;
  localparam int unsigned GROUP_CHANNELS = 3;
  localparam int unsigned CHANNELS_MAX = GROUPS_MAX * GROUP_CHANNELS;
  localparam int unsigned GROUP_IDX_W = 3;
  localparam int unsigned CHANNEL_IDX_W = 5;

  localparam int unsigned SAMPLE_W = 24;
  localparam int unsigned DEV_W = SAMPLE_W + 1;
  localparam int unsigned DRIFT_FRAC_W = 16;
  localparam int unsigned DRIFT_W = DEV_W + DRIFT_FRAC_W;
  localparam int unsigned DRIFT_DIFF_W = DRIFT_W + 1;
  localparam int unsigned LIMIT_W = 24;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned PRESCALE_W = 16;
  localparam int unsigned PERIOD_W = 24;
  localparam int unsigned PERSIST_W = 4;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned IRQ_W = 5;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // Internal timing after an accepted tick in cycle T: clears pulse in T + 1,
  // group g's slot is valid in T + SLOT_LEAD + g and its commit in
  // T + COMMIT_LEAD + g, and frame done is high in T + GROUPS + FRAME_EXTRA
  localparam int unsigned SLOT_LEAD = 2;
  localparam int unsigned COMMIT_LEAD = 8;
  localparam int unsigned FRAME_EXTRA = COMMIT_LEAD;
  localparam int unsigned PERIOD_MIN = 32;

  typedef logic signed [SAMPLE_W-1:0] bya_sample_t;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_PERIOD = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_PRESCALE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_GROUP_ENABLE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_CLEAR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LATCHED = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_COUNT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_OVERRUN_COUNT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_RECORD = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_FRAME = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h040;

  // Per group g: base + g * stride
  localparam logic [APB_ADDR_W-1:0] REG_GROUP_BASE = 12'h100;
  localparam int unsigned REG_GROUP_STRIDE = 'h20;
  localparam logic [APB_ADDR_W-1:0] REG_GROUP_CFG = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_LIMIT = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_TIMEOUT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_MIN = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_MAX = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_WARN = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_LIMIT = 12'h018;

  localparam logic [APB_ADDR_W-1:0] REG_RESULT_BASE = 12'h200;
  localparam int unsigned REG_RESULT_STRIDE = 'h8;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_VALUE = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_STATUS = 12'h004;

  // Per channel c: base + c * stride
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_BASE = 12'h400;
  localparam int unsigned REG_CHAN_STRIDE = 'h10;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_STATUS = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_LO = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_HI = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_SAMPLE = 12'h00C;

  localparam logic [APB_DATA_W-1:0] VOTER_ID = 32'h4259_564F;
  localparam logic [APB_DATA_W-1:0] VOTER_VERSION = 32'h0001_0000;

  // ==========================================================================
  // Reset values
  // ==========================================================================
  localparam logic [PERIOD_W-1:0] FRAME_PERIOD_RESET = PERIOD_W'(57_499);
  localparam logic [PRESCALE_W-1:0] PRESCALE_RESET = PRESCALE_W'(574);
  localparam logic [PERSIST_W-1:0] PERSIST_RESET = PERSIST_W'(3);
  localparam logic [SHIFT_W-1:0] DRIFT_SHIFT_RESET = SHIFT_W'(8);
  localparam logic SINGLE_OK_RESET = 1'b0;
  localparam logic [LIMIT_W-1:0] DEV_LIMIT_RESET = LIMIT_W'(64);
  localparam logic [AGE_W-1:0] TIMEOUT_RESET = AGE_W'(1000);
  localparam bya_sample_t RANGE_MIN_RESET = bya_sample_t'({1'b1, {(SAMPLE_W - 1) {1'b0}}});
  localparam bya_sample_t RANGE_MAX_RESET = bya_sample_t'({1'b0, {(SAMPLE_W - 1) {1'b1}}});
  localparam logic [LIMIT_W-1:0] DRIFT_WARN_RESET = LIMIT_W'(32);
  localparam logic [LIMIT_W-1:0] DRIFT_LIMIT_RESET = LIMIT_W'(128);

  // ==========================================================================
  // Field positions
  // ==========================================================================
  // CTRL
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_TICK_SRC = 1;

  // STATUS
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_FAIL = 1;

  // GROUP_CFG
  localparam int unsigned GCFG_PERSIST_LSB = 0;
  localparam int unsigned GCFG_SHIFT_LSB = 4;
  localparam int unsigned GCFG_SINGLE_OK = 8;

  // RESULT_STATUS
  localparam int unsigned RSTAT_VALID = 0;
  localparam int unsigned RSTAT_DEGRADED = 1;
  localparam int unsigned RSTAT_FAIL = 2;
  localparam int unsigned RSTAT_USABLE_LSB = 4;
  localparam int unsigned RSTAT_DISAGREE_LSB = 8;

  // CHAN_STATUS: sticky bits [6:0], live state above
  localparam int unsigned CSTAT_ERROR = 0;
  localparam int unsigned CSTAT_STALE = 1;
  localparam int unsigned CSTAT_RANGE = 2;
  localparam int unsigned CSTAT_DISABLED = 3;
  localparam int unsigned CSTAT_LATCHED_OUT = 4;
  localparam int unsigned CSTAT_DISAGREE = 5;
  localparam int unsigned CSTAT_DRIFT_WARN = 6;
  localparam int unsigned CSTAT_STICKY_W = 7;
  localparam int unsigned CSTAT_LATCHED = 8;
  localparam int unsigned CSTAT_CAUSE_PERSIST = 9;
  localparam int unsigned CSTAT_CAUSE_DRIFT = 10;
  localparam int unsigned CSTAT_PERSIST_LSB = 12;

  // FAULT_RECORD
  localparam int unsigned FAULT_CHANNEL_LSB = 0;
  localparam int unsigned FAULT_CAUSE_PERSIST = 8;
  localparam int unsigned FAULT_CAUSE_DRIFT = 9;
  localparam int unsigned FAULT_VALID = 31;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_LATCH_OUT = 1;
  localparam int unsigned IRQ_DRIFT_WARN = 2;
  localparam int unsigned IRQ_GROUP_FAIL = 3;
  localparam int unsigned IRQ_OVERRUN = 4;

  // ==========================================================================
  // Ports
  // ==========================================================================
  // One channel's sample input
  typedef struct packed {
    logic        valid;
    logic        error;
    bya_sample_t value;
  } bya_voter_sample_t;

  // One group's result output
  typedef struct packed {
    logic [GROUP_CHANNELS-1:0] disagree;
    logic [GROUP_CHANNELS-1:0] usable;
    logic                      fail;
    logic                      degraded;
    logic                      valid;
    bya_sample_t               value;
  } bya_voter_result_t;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // Time bases and block control, acting at once
  typedef struct packed {
    logic                  enable;
    logic                  tick_external;
    logic [PERIOD_W-1:0]   frame_period;
    logic [PRESCALE_W-1:0] prescale;
  } bya_voter_ctrl_t;

  // One group's configuration, shadowed at each accepted tick
  typedef struct packed {
    logic [PERSIST_W-1:0] persist;
    logic [SHIFT_W-1:0]   drift_shift;
    logic                 single_ok;
    logic [LIMIT_W-1:0]   dev_limit;
    logic [AGE_W-1:0]     timeout;
    bya_sample_t          range_min;
    bya_sample_t          range_max;
    logic [LIMIT_W-1:0]   drift_warn;
    logic [LIMIT_W-1:0]   drift_limit;
  } bya_voter_gcfg_t;

  localparam bya_voter_gcfg_t GCFG_RESET = '{
      persist: PERSIST_RESET,
      drift_shift: DRIFT_SHIFT_RESET,
      single_ok: SINGLE_OK_RESET,
      dev_limit: DEV_LIMIT_RESET,
      timeout: TIMEOUT_RESET,
      range_min: RANGE_MIN_RESET,
      range_max: RANGE_MAX_RESET,
      drift_warn: DRIFT_WARN_RESET,
      drift_limit: DRIFT_LIMIT_RESET
  };

  // ==========================================================================
  // Capture and snapshot
  // ==========================================================================
  typedef struct packed {
    logic             error;
    logic [AGE_W-1:0] age;
    bya_sample_t      value;
  } bya_voter_chan_t;

  // One channel in a slot: its snapshot and its shadowed enable
  typedef struct packed {
    logic            enabled;
    bya_voter_chan_t snap;
  } bya_voter_slot_chan_t;

  // One group issued into the vote pipeline
  typedef struct packed {
    logic                                       valid;
    logic                                       last;
    logic [GROUP_IDX_W-1:0]                     group;
    logic                                       enabled;
    bya_voter_gcfg_t                            cfg;
    bya_voter_slot_chan_t [GROUP_CHANNELS-1:0]  chan;
  } bya_voter_slot_t;

  // ==========================================================================
  // Commit of one group
  // ==========================================================================
  // Reasons and events of one channel in its group's commit
  typedef struct packed {
    logic error;
    logic stale;
    logic range;
    logic disabled;
    logic latched_out;
    logic disagree;
    logic drift_warn;
    logic latch_persist;
    logic latch_drift;
  } bya_voter_chan_event_t;

  typedef struct packed {
    logic                                        valid;
    logic                                        last;
    logic [GROUP_IDX_W-1:0]                      group;
    logic                                        enabled;
    bya_voter_result_t                           result;
    bya_voter_chan_event_t [GROUP_CHANNELS-1:0]  chan;
  } bya_voter_commit_t;

  // Per-channel latch state held by the vote pipeline
  typedef struct packed {
    logic                 latched;
    logic                 cause_persist;
    logic                 cause_drift;
    logic [PERSIST_W-1:0] persist_count;
  } bya_voter_chan_state_t;

  typedef logic signed [DRIFT_W-1:0] bya_drift_t;

endpackage
