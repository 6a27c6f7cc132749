// ============================================================================
// bya_voter_regs.sv : APB registers, status, counters and results
// ============================================================================

module bya_voter_regs
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   apb_psel_i,
    input  logic                                   apb_penable_i,
    input  logic                                   apb_pwrite_i,
    input  logic                  [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic                  [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic                  [APB_STRB_W-1:0] apb_pstrb_i,
    output logic                  [APB_DATA_W-1:0] apb_prdata_o,
    output logic                                   apb_pready_o,
    output logic                                   apb_pslverr_o,
    input  logic                                   seq_reg_tick_d_i,
    input  logic                                   seq_reg_overrun_d_i,
    input  logic                                   seq_reg_busy_q_i,
    input  bya_sample_t           [  CHANNELS-1:0] cap_reg_sample_q_i,
    input  bya_voter_commit_t                      vote_reg_commit_q_i,
    input  bya_voter_chan_state_t [  CHANNELS-1:0] vote_reg_state_q_i,
    input  bya_drift_t            [  CHANNELS-1:0] drift_reg_estimate_q_i,
    output logic                  [PRESCALE_W-1:0] reg_cap_prescale_q_o,
    output logic                                   reg_seq_enable_q_o,
    output logic                                   reg_seq_tick_external_q_o,
    output logic                  [  PERIOD_W-1:0] reg_seq_frame_period_q_o,
    output bya_voter_gcfg_t       [    GROUPS-1:0] reg_seq_gcfg_q_o,
    output logic                  [  CHANNELS-1:0] reg_seq_chan_enable_q_o,
    output logic                  [    GROUPS-1:0] reg_seq_group_enable_q_o,
    output logic                  [  CHANNELS-1:0] reg_seq_clear_q_o,
    output bya_voter_result_t     [    GROUPS-1:0] result_o,
    output logic                                   frame_done_o,
    output logic                                   fail_o,
    output logic                                   irq_o
);

  typedef logic [APB_DATA_W-1:0] word_t;

  // ==========================================================================
  // Address fields
  // ==========================================================================
  // Decode tables are padded to the whole index range, so a decoded index
  // never selects outside them. Entries past GROUPS or CHANNELS are unmapped.
  localparam int unsigned GROUP_SLOTS = 2 ** GROUP_IDX_W;
  localparam int unsigned CHAN_SLOTS = 2 ** CHANNEL_IDX_W;

  localparam int unsigned BLOCK_IDX_W = 6;
  localparam int unsigned GROUP_REG_LSB = $clog2(REG_GROUP_STRIDE);
  localparam int unsigned RESULT_REG_LSB = $clog2(REG_RESULT_STRIDE);
  localparam int unsigned CHAN_REG_LSB = $clog2(REG_CHAN_STRIDE);
  localparam int unsigned GROUP_FIELD_W = GROUP_REG_LSB - 2;
  localparam int unsigned RESULT_FIELD_W = RESULT_REG_LSB - 2;
  localparam int unsigned CHAN_FIELD_W = CHAN_REG_LSB - 2;
  localparam int unsigned RESULT_IDX_MSB = RESULT_REG_LSB + GROUP_IDX_W - 1;
  localparam int unsigned CHAN_IDX_MSB = CHAN_REG_LSB + CHANNEL_IDX_W - 1;

  typedef logic [BLOCK_IDX_W-1:0] block_idx_t;
  typedef logic [GROUP_FIELD_W-1:0] group_field_t;
  typedef logic [CHAN_FIELD_W-1:0] chan_field_t;

  // Legal values
  localparam word_t CHAN_MASK = word_t'((64'd1 << CHANNELS) - 1);
  localparam word_t GROUP_MASK = word_t'((64'd1 << GROUPS) - 1);
  localparam word_t IRQ_MASK = word_t'((64'd1 << IRQ_W) - 1);
  localparam word_t CTRL_MASK = word_t'((1 << CTRL_ENABLE) | (1 << CTRL_TICK_SRC));
  localparam word_t FAULT_CLEAR = word_t'(64'd1 << FAULT_VALID);
  localparam word_t STICKY_MASK = word_t'((64'd1 << CSTAT_STICKY_W) - 1);
  localparam word_t GCFG_MASK = word_t'((64'd1 << (GCFG_SINGLE_OK + 1)) - 1);
  localparam logic [PERIOD_W-1:0] PERIOD_LESS_MIN = PERIOD_W'(PERIOD_MIN - 1);

  localparam word_t CONFIG_VALUE = word_t'((CHANNELS << 8) | GROUPS);

  // ==========================================================================
  // State
  // ==========================================================================
  bya_voter_ctrl_t                                            ctrl_q;
  logic              [      CHANNELS-1:0]                     chan_enable_q;
  logic              [        GROUPS-1:0]                     group_enable_q;
  bya_voter_gcfg_t   [        GROUPS-1:0]                     gcfg_q;
  logic              [      CHANNELS-1:0]                     clear_q;
  logic              [      CHANNELS-1:0][CSTAT_STICKY_W-1:0] sticky_q;

  logic                                                       fault_valid_q;
  logic              [ CHANNEL_IDX_W-1:0]                     fault_channel_q;
  logic                                                       fault_persist_q;
  logic                                                       fault_drift_q;
  logic              [       COUNT_W-1:0]                     fault_frame_q;

  logic              [       COUNT_W-1:0]                     frame_count_q;
  logic              [       COUNT_W-1:0]                     overrun_count_q;
  logic              [         IRQ_W-1:0]                     irq_status_q;
  logic              [         IRQ_W-1:0]                     irq_enable_q;
  logic                                                       irq_q;

  logic                                                       frame_fail_q;
  logic                                                       fail_q;
  bya_voter_result_t [        GROUPS-1:0]                     stage_q;
  bya_voter_result_t [        GROUPS-1:0]                     result_q;
  logic                                                       frame_done_q;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                                                       access;
  logic                                                       aligned;
  logic                                                       block_hit;
  logic                                                       group_hit;
  logic                                                       result_hit;
  logic                                                       chan_hit;
  block_idx_t                                                 block_sel;
  logic              [   GROUP_IDX_W-1:0]                     group_sel;
  group_field_t                                               group_reg;
  logic              [   GROUP_IDX_W-1:0]                     result_sel;
  logic              [RESULT_FIELD_W-1:0]                     result_reg;
  logic              [ CHANNEL_IDX_W-1:0]                     chan_sel;
  chan_field_t                                                chan_reg;

  assign access = apb_psel_i & apb_penable_i;
  assign aligned = apb_paddr_i[1:0] == 2'b00;

  assign block_sel = apb_paddr_i[BLOCK_IDX_W+1:2];
  assign group_sel = apb_paddr_i[GROUP_REG_LSB+:GROUP_IDX_W];
  assign group_reg = apb_paddr_i[GROUP_REG_LSB-1:2];
  assign result_sel = apb_paddr_i[RESULT_REG_LSB+:GROUP_IDX_W];
  assign result_reg = apb_paddr_i[RESULT_REG_LSB-1:2];
  assign chan_sel = apb_paddr_i[CHAN_REG_LSB+:CHANNEL_IDX_W];
  assign chan_reg = apb_paddr_i[CHAN_REG_LSB-1:2];

  assign block_hit = aligned && apb_paddr_i[APB_ADDR_W-1:8] == REG_ID[APB_ADDR_W-1:8];
  assign group_hit = aligned && apb_paddr_i[APB_ADDR_W-1:8] == REG_GROUP_BASE[APB_ADDR_W-1:8] &&
      32'(group_sel) < GROUPS;
  assign result_hit = aligned &&
      apb_paddr_i[APB_ADDR_W-1:RESULT_IDX_MSB+1] == REG_RESULT_BASE[APB_ADDR_W-1:RESULT_IDX_MSB+1] &&
      32'(result_sel) < GROUPS;
  assign chan_hit = aligned &&
      apb_paddr_i[APB_ADDR_W-1:CHAN_IDX_MSB+1] == REG_CHAN_BASE[APB_ADDR_W-1:CHAN_IDX_MSB+1] &&
      32'(chan_sel) < CHANNELS;

  // ==========================================================================
  // Read words
  // ==========================================================================
  word_t                                          block_word;
  logic                                           block_mapped;
  logic                                           block_writable;
  logic                                           block_legal;
  word_t [GROUP_SLOTS-1:0][ 2**GROUP_FIELD_W-1:0] group_words;
  word_t [GROUP_SLOTS-1:0][2**RESULT_FIELD_W-1:0] result_words;
  word_t [ CHAN_SLOTS-1:0][  2**CHAN_FIELD_W-1:0] chan_words;
  word_t [   CHANNELS-1:0]                        chan_status;
  logic  [   CHANNELS-1:0]                        latched;
  word_t                                          wdata;

  assign wdata = apb_pwdata_i;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      latched[c]                                   = vote_reg_state_q_i[c].latched;
      chan_status[c]                               = '0;
      chan_status[c][CSTAT_STICKY_W-1:0]           = sticky_q[c];
      chan_status[c][CSTAT_LATCHED]                = vote_reg_state_q_i[c].latched;
      chan_status[c][CSTAT_CAUSE_PERSIST]          = vote_reg_state_q_i[c].cause_persist;
      chan_status[c][CSTAT_CAUSE_DRIFT]            = vote_reg_state_q_i[c].cause_drift;
      chan_status[c][CSTAT_PERSIST_LSB+:PERSIST_W] = vote_reg_state_q_i[c].persist_count;
    end
  end

  // Block registers, with their access types and legal values
  always_comb begin
    block_word     = '0;
    block_mapped   = 1'b1;
    block_writable = 1'b0;
    block_legal    = 1'b0;
    case (block_sel)
      REG_ID[BLOCK_IDX_W+1:2]:            block_word = VOTER_ID;
      REG_VERSION[BLOCK_IDX_W+1:2]:       block_word = VOTER_VERSION;
      REG_CONFIG[BLOCK_IDX_W+1:2]:        block_word = CONFIG_VALUE;
      REG_CTRL[BLOCK_IDX_W+1:2]: begin
        block_word[CTRL_ENABLE]   = ctrl_q.enable;
        block_word[CTRL_TICK_SRC] = ctrl_q.tick_external;
        block_writable            = 1'b1;
        block_legal               = (wdata & ~CTRL_MASK) == '0;
      end
      REG_STATUS[BLOCK_IDX_W+1:2]: begin
        block_word[STATUS_BUSY] = seq_reg_busy_q_i;
        block_word[STATUS_FAIL] = fail_q;
      end
      REG_FRAME_PERIOD[BLOCK_IDX_W+1:2]: begin
        block_word = word_t'(ctrl_q.frame_period);
        block_writable = 1'b1;
        block_legal = wdata[APB_DATA_W-1:PERIOD_W] == '0 && wdata[PERIOD_W-1:0] >= PERIOD_LESS_MIN;
      end
      REG_PRESCALE[BLOCK_IDX_W+1:2]: begin
        block_word     = word_t'(ctrl_q.prescale);
        block_writable = 1'b1;
        block_legal    = wdata[APB_DATA_W-1:PRESCALE_W] == '0;
      end
      REG_CHAN_ENABLE[BLOCK_IDX_W+1:2]: begin
        block_word     = word_t'(chan_enable_q);
        block_writable = 1'b1;
        block_legal    = (wdata & ~CHAN_MASK) == '0;
      end
      REG_GROUP_ENABLE[BLOCK_IDX_W+1:2]: begin
        block_word     = word_t'(group_enable_q);
        block_writable = 1'b1;
        block_legal    = (wdata & ~GROUP_MASK) == '0;
      end
      REG_CHAN_CLEAR[BLOCK_IDX_W+1:2]: begin
        block_word     = word_t'(clear_q);
        block_writable = 1'b1;
        block_legal    = (wdata & ~CHAN_MASK) == '0;
      end
      REG_LATCHED[BLOCK_IDX_W+1:2]:       block_word = word_t'(latched);
      REG_FRAME_COUNT[BLOCK_IDX_W+1:2]:   block_word = frame_count_q;
      REG_OVERRUN_COUNT[BLOCK_IDX_W+1:2]: block_word = overrun_count_q;
      REG_FAULT_RECORD[BLOCK_IDX_W+1:2]: begin
        block_word[FAULT_CHANNEL_LSB+:CHANNEL_IDX_W] = fault_channel_q;
        block_word[FAULT_CAUSE_PERSIST]              = fault_persist_q;
        block_word[FAULT_CAUSE_DRIFT]                = fault_drift_q;
        block_word[FAULT_VALID]                      = fault_valid_q;
        block_writable                               = 1'b1;
        block_legal                                  = (wdata & ~FAULT_CLEAR) == '0;
      end
      REG_FAULT_FRAME[BLOCK_IDX_W+1:2]:   block_word = fault_frame_q;
      REG_IRQ_STATUS[BLOCK_IDX_W+1:2]: begin
        block_word     = word_t'(irq_status_q);
        block_writable = 1'b1;
        block_legal    = (wdata & ~IRQ_MASK) == '0;
      end
      REG_IRQ_ENABLE[BLOCK_IDX_W+1:2]: begin
        block_word     = word_t'(irq_enable_q);
        block_writable = 1'b1;
        block_legal    = (wdata & ~IRQ_MASK) == '0;
      end
      default:                            block_mapped = 1'b0;
    endcase
  end

  // Group registers
  always_comb begin
    group_words = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_words[g][REG_GROUP_CFG[GROUP_REG_LSB-1:2]] = word_t'({
        gcfg_q[g].single_ok, gcfg_q[g].drift_shift, gcfg_q[g].persist
      });
      group_words[g][REG_DEV_LIMIT[GROUP_REG_LSB-1:2]] = word_t'(gcfg_q[g].dev_limit);
      group_words[g][REG_TIMEOUT[GROUP_REG_LSB-1:2]] = word_t'(gcfg_q[g].timeout);
      group_words[g][REG_RANGE_MIN[GROUP_REG_LSB-1:2]] = word_t'(gcfg_q[g].range_min);
      group_words[g][REG_RANGE_MAX[GROUP_REG_LSB-1:2]] = word_t'(gcfg_q[g].range_max);
      group_words[g][REG_DRIFT_WARN[GROUP_REG_LSB-1:2]] = word_t'(gcfg_q[g].drift_warn);
      group_words[g][REG_DRIFT_LIMIT[GROUP_REG_LSB-1:2]] = word_t'(gcfg_q[g].drift_limit);
    end
  end

  logic group_mapped;
  logic group_legal;

  assign group_mapped = group_reg <= REG_DRIFT_LIMIT[GROUP_REG_LSB-1:2];

  always_comb begin
    case (group_reg)
      REG_GROUP_CFG[GROUP_REG_LSB-1:2]:
      group_legal = (wdata & ~GCFG_MASK) == '0 && wdata[GCFG_PERSIST_LSB+:PERSIST_W] != '0;
      REG_TIMEOUT[GROUP_REG_LSB-1:2]: group_legal = wdata[APB_DATA_W-1:AGE_W] == '0;
      REG_RANGE_MIN[GROUP_REG_LSB-1:2], REG_RANGE_MAX[GROUP_REG_LSB-1:2]:
      group_legal = wdata[APB_DATA_W-1:SAMPLE_W-1] == '0 || wdata[APB_DATA_W-1:SAMPLE_W-1] == '1;
      default: group_legal = wdata[APB_DATA_W-1:LIMIT_W] == '0;
    endcase
  end

  // Result registers
  always_comb begin
    result_words = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      result_words[g][0] = word_t'(result_q[g].value);
      result_words[g][1][RSTAT_VALID] = result_q[g].valid;
      result_words[g][1][RSTAT_DEGRADED] = result_q[g].degraded;
      result_words[g][1][RSTAT_FAIL] = result_q[g].fail;
      result_words[g][1][RSTAT_USABLE_LSB+:GROUP_CHANNELS] = result_q[g].usable;
      result_words[g][1][RSTAT_DISAGREE_LSB+:GROUP_CHANNELS] = result_q[g].disagree;
    end
  end

  // Channel registers
  always_comb begin
    chan_words = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      chan_words[c][REG_CHAN_STATUS[CHAN_REG_LSB-1:2]] = chan_status[c];
      chan_words[c][REG_DRIFT_LO[CHAN_REG_LSB-1:2]] = unsigned'(drift_reg_estimate_q_i[c][APB_DATA_W-1:0]);
      chan_words[c][REG_DRIFT_HI[CHAN_REG_LSB-1:2]] =
          word_t'(signed'(drift_reg_estimate_q_i[c][DRIFT_W-1:APB_DATA_W]));
      chan_words[c][REG_CHAN_SAMPLE[CHAN_REG_LSB-1:2]] = word_t'(cap_reg_sample_q_i[c]);
    end
  end

  // ==========================================================================
  // Access check and read data
  // ==========================================================================
  logic  mapped;
  logic  writable;
  logic  legal;
  logic  error;
  word_t rdata;

  always_comb begin
    mapped   = 1'b0;
    writable = 1'b0;
    legal    = 1'b0;
    if (block_hit) begin
      mapped   = block_mapped;
      writable = block_writable;
      legal    = block_legal;
    end else if (group_hit) begin
      mapped   = group_mapped;
      writable = 1'b1;
      legal    = group_legal;
    end else if (result_hit || chan_hit) begin
      mapped   = 1'b1;
      writable = chan_hit && chan_reg == REG_CHAN_STATUS[CHAN_REG_LSB-1:2];
      legal    = (wdata & ~STICKY_MASK) == '0;
    end
  end

  assign error = !mapped || (apb_pwrite_i && (!writable || !legal || apb_pstrb_i != '1));

  // Read data is selected by page alone. Every unmapped entry of the padded
  // tables reads zero, so the slower range checks stay off this path.
  logic block_page;
  logic group_page;
  logic result_page;
  logic chan_page;

  assign block_page = apb_paddr_i[APB_ADDR_W-1:8] == REG_ID[APB_ADDR_W-1:8];
  assign group_page = apb_paddr_i[APB_ADDR_W-1:8] == REG_GROUP_BASE[APB_ADDR_W-1:8];
  assign result_page = apb_paddr_i[APB_ADDR_W-1:RESULT_IDX_MSB+1] ==
      REG_RESULT_BASE[APB_ADDR_W-1:RESULT_IDX_MSB+1];
  assign chan_page = apb_paddr_i[APB_ADDR_W-1:CHAN_IDX_MSB+1] ==
      REG_CHAN_BASE[APB_ADDR_W-1:CHAN_IDX_MSB+1];

  always_comb begin
    rdata = '0;
    if (block_page) begin
      rdata = block_word;
    end
    if (group_page) begin
      rdata = rdata | group_words[group_sel][group_reg];
    end
    if (result_page) begin
      rdata = rdata | result_words[result_sel][result_reg];
    end
    if (chan_page) begin
      rdata = rdata | chan_words[chan_sel][chan_reg];
    end
  end

  // A transfer during reset is not accepted
  assign apb_pready_o  = rst_ni;
  assign apb_pslverr_o = access & error;
  assign apb_prdata_o  = access && !apb_pwrite_i && aligned ? rdata : '0;

  // ==========================================================================
  // Write strobes
  // ==========================================================================
  logic                write;
  logic                block_write;
  logic [  GROUPS-1:0] group_write;
  logic [CHANNELS-1:0] chan_status_write;
  logic                ctrl_write;
  logic                period_write;
  logic                prescale_write;
  logic                chan_enable_write;
  logic                group_enable_write;
  logic                clear_write;
  logic                fault_clear;
  logic                irq_status_write;
  logic                irq_enable_write;

  assign write = access & apb_pwrite_i & ~error;
  assign block_write = write & block_hit;

  assign ctrl_write = block_write && block_sel == REG_CTRL[BLOCK_IDX_W+1:2];
  assign period_write = block_write && block_sel == REG_FRAME_PERIOD[BLOCK_IDX_W+1:2];
  assign prescale_write = block_write && block_sel == REG_PRESCALE[BLOCK_IDX_W+1:2];
  assign chan_enable_write = block_write && block_sel == REG_CHAN_ENABLE[BLOCK_IDX_W+1:2];
  assign group_enable_write = block_write && block_sel == REG_GROUP_ENABLE[BLOCK_IDX_W+1:2];
  assign clear_write = block_write && block_sel == REG_CHAN_CLEAR[BLOCK_IDX_W+1:2];
  assign fault_clear = block_write && block_sel == REG_FAULT_RECORD[BLOCK_IDX_W+1:2] && wdata[FAULT_VALID];
  assign irq_status_write = block_write && block_sel == REG_IRQ_STATUS[BLOCK_IDX_W+1:2];
  assign irq_enable_write = block_write && block_sel == REG_IRQ_ENABLE[BLOCK_IDX_W+1:2];

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_write[g] = write && group_hit && group_sel == GROUP_IDX_W'(g);
    end
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      chan_status_write[c] = write && chan_hit && chan_sel == CHANNEL_IDX_W'(c);
    end
  end

  // ==========================================================================
  // Control and time bases
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q.enable        <= 1'b0;
      ctrl_q.tick_external <= 1'b0;
    end else if (ctrl_write) begin
      ctrl_q.enable        <= wdata[CTRL_ENABLE];
      ctrl_q.tick_external <= wdata[CTRL_TICK_SRC];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q.frame_period <= FRAME_PERIOD_RESET;
    end else if (period_write) begin
      ctrl_q.frame_period <= wdata[PERIOD_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q.prescale <= PRESCALE_RESET;
    end else if (prescale_write) begin
      ctrl_q.prescale <= wdata[PRESCALE_W-1:0];
    end
  end

  // ==========================================================================
  // Enables and group configuration
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_enable_q <= '1;
    end else if (chan_enable_write) begin
      chan_enable_q <= wdata[CHANNELS-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_enable_q <= '1;
    end else if (group_enable_write) begin
      group_enable_q <= wdata[GROUPS-1:0];
    end
  end

  for (genvar g = 0; g < int'(GROUPS); g++) begin : g_group_cfg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gcfg_q[g] <= GCFG_RESET;
      end else if (group_write[g]) begin
        case (group_reg)
          REG_GROUP_CFG[GROUP_REG_LSB-1:2]: begin
            gcfg_q[g].persist     <= wdata[GCFG_PERSIST_LSB+:PERSIST_W];
            gcfg_q[g].drift_shift <= wdata[GCFG_SHIFT_LSB+:SHIFT_W];
            gcfg_q[g].single_ok   <= wdata[GCFG_SINGLE_OK];
          end
          REG_DEV_LIMIT[GROUP_REG_LSB-1:2]:   gcfg_q[g].dev_limit <= wdata[LIMIT_W-1:0];
          REG_TIMEOUT[GROUP_REG_LSB-1:2]:     gcfg_q[g].timeout <= wdata[AGE_W-1:0];
          REG_RANGE_MIN[GROUP_REG_LSB-1:2]:   gcfg_q[g].range_min <= signed'(wdata[SAMPLE_W-1:0]);
          REG_RANGE_MAX[GROUP_REG_LSB-1:2]:   gcfg_q[g].range_max <= signed'(wdata[SAMPLE_W-1:0]);
          REG_DRIFT_WARN[GROUP_REG_LSB-1:2]:  gcfg_q[g].drift_warn <= wdata[LIMIT_W-1:0];
          REG_DRIFT_LIMIT[GROUP_REG_LSB-1:2]: gcfg_q[g].drift_limit <= wdata[LIMIT_W-1:0];
          default:                            ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Pending channel clears
  // ==========================================================================
  // A write in the tick cycle is kept for the next tick
  logic [CHANNELS-1:0] clear_d;

  always_comb begin
    clear_d = seq_reg_tick_d_i ? '0 : clear_q;
    if (clear_write) begin
      clear_d = clear_d | wdata[CHANNELS-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else if (seq_reg_tick_d_i || clear_write) begin
      clear_q <= clear_d;
    end
  end

  // ==========================================================================
  // Commit decode
  // ==========================================================================
  bya_voter_commit_t                                          commit;
  logic              [        GROUPS-1:0]                     commit_hit;
  logic              [GROUP_CHANNELS-1:0]                     commit_latch;
  logic                                                       latch_any;
  logic                                                       warn_any;
  logic                                                       frame_last;
  logic                                                       commit_fail;
  logic              [      CHANNELS-1:0][CSTAT_STICKY_W-1:0] sticky_set;

  assign commit = vote_reg_commit_q_i;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      commit_hit[g] = commit.valid && commit.group == GROUP_IDX_W'(g);
    end
    for (int unsigned k = 0; k < GROUP_CHANNELS; k++) begin
      commit_latch[k] = commit.valid & (commit.chan[k].latch_persist | commit.chan[k].latch_drift);
    end
  end

  assign latch_any   = |commit_latch;
  assign frame_last  = commit.valid & commit.last;
  assign commit_fail = commit.valid & commit.enabled & commit.result.fail;

  always_comb begin
    warn_any = 1'b0;
    for (int unsigned k = 0; k < GROUP_CHANNELS; k++) begin
      warn_any = warn_any | (commit.valid & commit.chan[k].drift_warn);
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned k = 0; k < GROUP_CHANNELS; k++) begin
        sticky_set[GROUP_CHANNELS*g+k] = '0;
        if (commit_hit[g]) begin
          sticky_set[GROUP_CHANNELS*g+k][CSTAT_ERROR]       = commit.chan[k].error;
          sticky_set[GROUP_CHANNELS*g+k][CSTAT_STALE]       = commit.chan[k].stale;
          sticky_set[GROUP_CHANNELS*g+k][CSTAT_RANGE]       = commit.chan[k].range;
          sticky_set[GROUP_CHANNELS*g+k][CSTAT_DISABLED]    = commit.chan[k].disabled;
          sticky_set[GROUP_CHANNELS*g+k][CSTAT_LATCHED_OUT] = commit.chan[k].latched_out;
          sticky_set[GROUP_CHANNELS*g+k][CSTAT_DISAGREE]    = commit.chan[k].disagree;
          sticky_set[GROUP_CHANNELS*g+k][CSTAT_DRIFT_WARN]  = commit.chan[k].drift_warn;
        end
      end
    end
  end

  // ==========================================================================
  // Sticky channel status
  // ==========================================================================
  for (genvar c = 0; c < int'(CHANNELS); c++) begin : g_sticky
    logic [CSTAT_STICKY_W-1:0] sticky_clear;

    assign sticky_clear = chan_status_write[c] ? wdata[CSTAT_STICKY_W-1:0] : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sticky_q[c] <= '0;
      end else if (chan_status_write[c] || sticky_set[c] != '0) begin
        sticky_q[c] <= (sticky_q[c] & ~sticky_clear) | sticky_set[c];
      end
    end
  end

  // ==========================================================================
  // Fault record
  // ==========================================================================
  // The lowest latching channel of the committing group is recorded, with the
  // frame number FRAME_COUNT will take at this frame's frame done.
  logic [CHANNEL_IDX_W-1:0] chan_base;
  logic [CHANNEL_IDX_W-1:0] latch_channel;
  logic                     latch_persist;
  logic                     latch_drift;
  logic [      COUNT_W-1:0] frame_count_next;

  assign frame_count_next = frame_count_q + 1'b1;

  always_comb begin
    chan_base = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (commit_hit[g]) begin
        chan_base = CHANNEL_IDX_W'(GROUP_CHANNELS * g);
      end
    end
  end

  always_comb begin
    latch_channel = chan_base;
    latch_persist = commit.chan[0].latch_persist;
    latch_drift   = commit.chan[0].latch_drift;
    for (int k = int'(GROUP_CHANNELS) - 1; k >= 0; k--) begin
      if (commit_latch[k]) begin
        latch_channel = chan_base + CHANNEL_IDX_W'(unsigned'(k));
        latch_persist = commit.chan[k].latch_persist;
        latch_drift   = commit.chan[k].latch_drift;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q   <= 1'b0;
      fault_channel_q <= '0;
      fault_persist_q <= 1'b0;
      fault_drift_q   <= 1'b0;
      fault_frame_q   <= '0;
    end else if (latch_any && (!fault_valid_q || fault_clear)) begin
      fault_valid_q   <= 1'b1;
      fault_channel_q <= latch_channel;
      fault_persist_q <= latch_persist;
      fault_drift_q   <= latch_drift;
      fault_frame_q   <= frame_count_next;
    end else if (fault_clear) begin
      fault_valid_q   <= 1'b0;
      fault_channel_q <= '0;
      fault_persist_q <= 1'b0;
      fault_drift_q   <= 1'b0;
      fault_frame_q   <= '0;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_q <= '0;
    end else if (frame_last) begin
      frame_count_q <= frame_count_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_count_q <= '0;
    end else if (seq_reg_overrun_d_i) begin
      overrun_count_q <= overrun_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_d;

  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_FRAME_DONE] = frame_last;
    irq_set[IRQ_LATCH_OUT]  = latch_any;
    irq_set[IRQ_DRIFT_WARN] = warn_any;
    irq_set[IRQ_GROUP_FAIL] = frame_last & (frame_fail_q | commit_fail);
    irq_set[IRQ_OVERRUN]    = seq_reg_overrun_d_i;
  end

  assign irq_clear    = irq_status_write ? wdata[IRQ_W-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_d = irq_enable_write ? wdata[IRQ_W-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  // The staging set takes each group's commit and keeps its last valid value.
  // At the last commit the staging set, with that commit merged, is copied out.
  bya_voter_result_t [GROUPS-1:0] stage_d;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      stage_d[g] = stage_q[g];
      if (commit_hit[g]) begin
        stage_d[g] = commit.result;
        if (!commit.result.valid) begin
          stage_d[g].value = stage_q[g].value;
        end
      end
    end
  end

  for (genvar g = 0; g < int'(GROUPS); g++) begin : g_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q[g] <= '0;
      end else if (commit_hit[g]) begin
        stage_q[g] <= stage_d[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (frame_last) begin
      result_q <= stage_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_fail_q <= 1'b0;
      fail_q       <= 1'b0;
    end else if (frame_last) begin
      frame_fail_q <= 1'b0;
      fail_q       <= frame_fail_q | commit_fail;
    end else if (commit_fail) begin
      frame_fail_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_done_q <= 1'b0;
    end else begin
      frame_done_q <= frame_last;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign reg_cap_prescale_q_o      = ctrl_q.prescale;
  assign reg_seq_enable_q_o        = ctrl_q.enable;
  assign reg_seq_tick_external_q_o = ctrl_q.tick_external;
  assign reg_seq_frame_period_q_o  = ctrl_q.frame_period;
  assign reg_seq_gcfg_q_o          = gcfg_q;
  assign reg_seq_chan_enable_q_o   = chan_enable_q;
  assign reg_seq_group_enable_q_o  = group_enable_q;
  assign reg_seq_clear_q_o         = clear_q;

  assign result_o                  = result_q;
  assign frame_done_o              = frame_done_q;
  assign fail_o                    = fail_q;
  assign irq_o                     = irq_q;

endmodule
