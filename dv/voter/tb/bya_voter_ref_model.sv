// ============================================================================
// bya_voter_ref_model.sv : cycle reference model of the sensor voter
// ============================================================================

package bya_voter_ref_pkg;
  import bya_voter_pkg::bya_voter_sample_t;
  import bya_voter_pkg::bya_voter_result_t;
  import bya_voter_tb_pkg::*;

  localparam int AGE_MAX = (1 << AGE_W) - 1;
  localparam logic [31:0] FAULT_CLEAR = 32'h8000_0000;

  // ==========================================================================
  // Frame work computed at the accepted tick
  // ==========================================================================
  typedef struct {
    bit                        enabled;
    bya_voter_result_t         result;
    bit                        failed;
    bit                        latched[GROUP_CHANNELS];
    bit                        cause_persist[GROUP_CHANNELS];
    bit                        cause_drift[GROUP_CHANNELS];
    int                        persist_count[GROUP_CHANNELS];
    longint                    drift[GROUP_CHANNELS];
    logic [CSTAT_STICKY_W-1:0] sticky[GROUP_CHANNELS];
    bit                        latch_persist[GROUP_CHANNELS];
    bit                        latch_drift[GROUP_CHANNELS];
    bit                        drift_warn[GROUP_CHANNELS];
  } group_work_t;

  class bya_voter_ref_model;
    int unsigned                            groups;
    int unsigned                            channels;

    // ========================================================================
    // State
    // ========================================================================
    // Capture
    logic signed       [      SAMPLE_W-1:0] sample              [      CHANNELS_MAX];
    bit                                     sample_error        [      CHANNELS_MAX];
    int                                     age                 [      CHANNELS_MAX];
    int unsigned                            prescale_count;

    // Time base and control registers
    bit                                     enable;
    bit                                     tick_external;
    int unsigned                            frame_period;
    int unsigned                            prescale;
    int unsigned                            timer;

    // Shadowed registers and their shadows
    logic              [              31:0] chan_enable;
    logic              [              31:0] group_enable;
    group_cfg_t                             gcfg                [        GROUPS_MAX];
    logic              [              31:0] chan_enable_shadow;
    logic              [              31:0] group_enable_shadow;
    group_cfg_t                             gcfg_shadow         [        GROUPS_MAX];

    // Channel state
    bit                                     latched             [      CHANNELS_MAX];
    bit                                     cause_persist       [      CHANNELS_MAX];
    bit                                     cause_drift         [      CHANNELS_MAX];
    int                                     persist_count       [      CHANNELS_MAX];
    longint                                 drift               [      CHANNELS_MAX];
    logic              [CSTAT_STICKY_W-1:0] sticky              [      CHANNELS_MAX];
    logic              [              31:0] pending_clear;

    // Frame in flight: cycles since its tick, zero when idle
    int unsigned                            frame_step;
    group_work_t                            work                [        GROUPS_MAX];
    bit                                     work_fail;
    logic              [              31:0] work_frame_number;

    // Frame-level results and counters
    bya_voter_result_t                      result              [        GROUPS_MAX];
    bit                                     fail;
    logic              [              31:0] frame_count;
    logic              [              31:0] overrun_count;
    logic              [              31:0] fault_record;
    logic              [              31:0] fault_frame;
    logic              [         IRQ_W-1:0] irq_status;
    logic              [         IRQ_W-1:0] irq_enable;

    // ========================================================================
    // Inputs of one cycle
    // ========================================================================
    bya_voter_sample_t                      in_sample           [      CHANNELS_MAX];
    bit                                     in_frame_sync;
    bit                                     in_apb_access;
    bit                                     in_apb_write;
    logic              [    APB_ADDR_W-1:0] in_apb_addr;
    logic              [    APB_DATA_W-1:0] in_apb_wdata;
    logic              [    APB_STRB_W-1:0] in_apb_strb;

    // Events of the last step, for tests and coverage
    bit                                     last_tick_accepted;
    bit                                     last_tick_dropped;
    int unsigned                            frames_done;
    int unsigned                            ticks_dropped;
    int unsigned                            latch_outs;
    bit                                     fault_taken;
    bit                                     verbose;

    // Event counts for the test summary
    int unsigned                            seen_usable         [GROUP_CHANNELS + 1];
    int unsigned                            seen_pair_fail;
    int unsigned                            seen_degraded;
    int unsigned                            seen_disagree;
    int unsigned                            seen_persist;
    int unsigned                            seen_drift_latch;
    int unsigned                            seen_both_causes;
    int unsigned                            seen_drift_warn;
    int unsigned                            seen_drift_update;
    int unsigned                            seen_clears;
    int unsigned                            seen_bubbles;
    int unsigned                            seen_set_and_clear;
    int unsigned                            seen_fault_records;

    function new(int unsigned groups);
      this.groups   = groups;
      this.channels = groups * GROUP_CHANNELS;
      reset();
    endfunction

    // ========================================================================
    // Reset
    // ========================================================================
    logic [CSTAT_STICKY_W-1:0] sticky_clear_now[CHANNELS_MAX];

    function string summary();
      return $sformatf(
          {
            "EVENTS usable0=%0d usable1=%0d usable2=%0d usable3=%0d pair_fail=%0d degraded=%0d ",
            "disagree=%0d persist=%0d drift_latch=%0d both=%0d drift_warn=%0d ",
            "drift_update=%0d clears=%0d bubbles=%0d set_clear=%0d fault_records=%0d ",
            "dropped=%0d"
          },
          seen_usable[0],
          seen_usable[1],
          seen_usable[2],
          seen_usable[3],
          seen_pair_fail,
          seen_degraded,
          seen_disagree,
          seen_persist,
          seen_drift_latch,
          seen_both_causes,
          seen_drift_warn,
          seen_drift_update,
          seen_clears,
          seen_bubbles,
          seen_set_and_clear,
          seen_fault_records,
          ticks_dropped
      );
    endfunction

    function void reset();
      for (int c = 0; c < CHANNELS_MAX; c++) begin
        sample[c]        = '0;
        sample_error[c]  = 1'b0;
        age[c]           = AGE_MAX;
        latched[c]       = 1'b0;
        cause_persist[c] = 1'b0;
        cause_drift[c]   = 1'b0;
        persist_count[c] = 0;
        drift[c]         = 0;
        sticky[c]        = '0;
        in_sample[c]     = '0;
      end
      prescale_count      = 0;
      enable              = 1'b0;
      tick_external       = 1'b0;
      frame_period        = FRAME_PERIOD_RESET;
      prescale            = PRESCALE_RESET;
      timer               = 0;
      chan_enable         = channel_mask();
      group_enable        = group_mask();
      chan_enable_shadow  = chan_enable;
      group_enable_shadow = group_enable;
      for (int g = 0; g < GROUPS_MAX; g++) begin
        gcfg[g]        = GROUP_RESET;
        gcfg_shadow[g] = GROUP_RESET;
        result[g]      = '0;
      end
      pending_clear      = '0;
      frame_step         = 0;
      work_fail          = 1'b0;
      work_frame_number  = '0;
      fail               = 1'b0;
      frame_count        = '0;
      overrun_count      = '0;
      fault_record       = '0;
      fault_frame        = '0;
      irq_status         = '0;
      irq_enable         = '0;
      in_frame_sync      = 1'b0;
      in_apb_access      = 1'b0;
      in_apb_write       = 1'b0;
      in_apb_addr        = '0;
      in_apb_wdata       = '0;
      in_apb_strb        = '0;
      last_tick_accepted = 1'b0;
      last_tick_dropped  = 1'b0;
    endfunction

    function logic [31:0] channel_mask();
      return (channels >= 32) ? '1 : ((32'd1 << channels) - 32'd1);
    endfunction

    function logic [31:0] group_mask();
      return (32'd1 << groups) - 32'd1;
    endfunction

    // ========================================================================
    // Outputs of the current cycle
    // ========================================================================
    function bit frame_done();
      return frame_step == groups + DONE_DELAY;
    endfunction

    function bit busy();
      return frame_step != 0;
    endfunction

    function bit irq();
      return |(irq_status & irq_enable);
    endfunction

    // ========================================================================
    // Register map
    // ========================================================================
    typedef enum int {
      R_NONE,
      R_ID,
      R_VERSION,
      R_CONFIG,
      R_CTRL,
      R_STATUS,
      R_FRAME_PERIOD,
      R_PRESCALE,
      R_CHAN_ENABLE,
      R_GROUP_ENABLE,
      R_CHAN_CLEAR,
      R_LATCHED,
      R_FRAME_COUNT,
      R_OVERRUN_COUNT,
      R_FAULT_RECORD,
      R_FAULT_FRAME,
      R_IRQ_STATUS,
      R_IRQ_ENABLE,
      R_GROUP_CFG,
      R_DEV_LIMIT,
      R_TIMEOUT,
      R_RANGE_MIN,
      R_RANGE_MAX,
      R_DRIFT_WARN,
      R_DRIFT_LIMIT,
      R_RESULT_VALUE,
      R_RESULT_STATUS,
      R_CHAN_STATUS,
      R_DRIFT_LO,
      R_DRIFT_HI,
      R_CHAN_SAMPLE
    } reg_e;

    // Decode an address into a register and its group or channel index
    function reg_e decode(logic [APB_ADDR_W-1:0] addr, output int unsigned index);
      int unsigned a;
      a     = addr;
      index = 0;
      if (a[1:0] != 2'b00) return R_NONE;
      if (a < 'h100) begin
        case (a)
          REG_ID:            return R_ID;
          REG_VERSION:       return R_VERSION;
          REG_CONFIG:        return R_CONFIG;
          REG_CTRL:          return R_CTRL;
          REG_STATUS:        return R_STATUS;
          REG_FRAME_PERIOD:  return R_FRAME_PERIOD;
          REG_PRESCALE:      return R_PRESCALE;
          REG_CHAN_ENABLE:   return R_CHAN_ENABLE;
          REG_GROUP_ENABLE:  return R_GROUP_ENABLE;
          REG_CHAN_CLEAR:    return R_CHAN_CLEAR;
          REG_LATCHED:       return R_LATCHED;
          REG_FRAME_COUNT:   return R_FRAME_COUNT;
          REG_OVERRUN_COUNT: return R_OVERRUN_COUNT;
          REG_FAULT_RECORD:  return R_FAULT_RECORD;
          REG_FAULT_FRAME:   return R_FAULT_FRAME;
          REG_IRQ_STATUS:    return R_IRQ_STATUS;
          REG_IRQ_ENABLE:    return R_IRQ_ENABLE;
          default:           return R_NONE;
        endcase
      end
      if (a >= REG_GROUP_BASE && a < REG_GROUP_BASE + REG_GROUP_STRIDE * groups) begin
        index = (a - REG_GROUP_BASE) / REG_GROUP_STRIDE;
        case ((a - REG_GROUP_BASE) % REG_GROUP_STRIDE)
          REG_GROUP_CFG:   return R_GROUP_CFG;
          REG_DEV_LIMIT:   return R_DEV_LIMIT;
          REG_TIMEOUT:     return R_TIMEOUT;
          REG_RANGE_MIN:   return R_RANGE_MIN;
          REG_RANGE_MAX:   return R_RANGE_MAX;
          REG_DRIFT_WARN:  return R_DRIFT_WARN;
          REG_DRIFT_LIMIT: return R_DRIFT_LIMIT;
          default:         return R_NONE;
        endcase
      end
      if (a >= REG_RESULT_BASE && a < REG_RESULT_BASE + REG_RESULT_STRIDE * groups) begin
        index = (a - REG_RESULT_BASE) / REG_RESULT_STRIDE;
        return ((a - REG_RESULT_BASE) % REG_RESULT_STRIDE == REG_RESULT_VALUE) ?
            R_RESULT_VALUE : R_RESULT_STATUS;
      end
      if (a >= REG_CHAN_BASE && a < REG_CHAN_BASE + REG_CHAN_STRIDE * channels) begin
        index = (a - REG_CHAN_BASE) / REG_CHAN_STRIDE;
        case ((a - REG_CHAN_BASE) % REG_CHAN_STRIDE)
          REG_CHAN_STATUS: return R_CHAN_STATUS;
          REG_DRIFT_LO:    return R_DRIFT_LO;
          REG_DRIFT_HI:    return R_DRIFT_HI;
          default:         return R_CHAN_SAMPLE;
        endcase
      end
      return R_NONE;
    endfunction

    function logic [31:0] gcfg_word(group_cfg_t cfg);
      logic [31:0] word;
      word                              = '0;
      word[GCFG_PERSIST_LSB+:PERSIST_W] = cfg.persist;
      word[GCFG_SHIFT_LSB+:SHIFT_W]     = cfg.drift_shift;
      word[GCFG_SINGLE_OK]              = cfg.single_ok;
      return word;
    endfunction

    function logic [31:0] result_status_word(bya_voter_result_t r);
      logic [31:0] word;
      word                                     = '0;
      word[RSTAT_VALID]                        = r.valid;
      word[RSTAT_DEGRADED]                     = r.degraded;
      word[RSTAT_FAIL]                         = r.fail;
      word[RSTAT_USABLE_LSB+:GROUP_CHANNELS]   = r.usable;
      word[RSTAT_DISAGREE_LSB+:GROUP_CHANNELS] = r.disagree;
      return word;
    endfunction

    function logic [31:0] chan_status_word(int unsigned c);
      logic [31:0] word;
      word                               = '0;
      word[CSTAT_STICKY_W-1:0]           = sticky[c];
      word[CSTAT_LATCHED]                = latched[c];
      word[CSTAT_CAUSE_PERSIST]          = cause_persist[c];
      word[CSTAT_CAUSE_DRIFT]            = cause_drift[c];
      word[CSTAT_PERSIST_LSB+:PERSIST_W] = PERSIST_W'(persist_count[c]);
      return word;
    endfunction

    function logic [31:0] latched_word();
      logic [31:0] word;
      word = '0;
      for (int c = 0; c < channels; c++) word[c] = latched[c];
      return word;
    endfunction

    // Register value in the current cycle, error for an unmapped address
    function logic [31:0] read(logic [APB_ADDR_W-1:0] addr, output bit error);
      int unsigned index;
      logic [63:0] estimate;
      error = 1'b0;
      case (decode(
          addr, index
      ))
        R_ID:            return VOTER_ID;
        R_VERSION:       return VOTER_VERSION;
        R_CONFIG:        return (32'(channels) << CONFIG_CHANNELS_LSB) |
                                (32'(groups) << CONFIG_GROUPS_LSB);
        R_CTRL:          return {30'd0, tick_external, enable};
        R_STATUS:        return {30'd0, fail, busy()};
        R_FRAME_PERIOD:  return 32'(frame_period);
        R_PRESCALE:      return 32'(prescale);
        R_CHAN_ENABLE:   return chan_enable;
        R_GROUP_ENABLE:  return group_enable;
        R_CHAN_CLEAR:    return pending_clear;
        R_LATCHED:       return latched_word();
        R_FRAME_COUNT:   return frame_count;
        R_OVERRUN_COUNT: return overrun_count;
        R_FAULT_RECORD:  return fault_record;
        R_FAULT_FRAME:   return fault_frame;
        R_IRQ_STATUS:    return 32'(irq_status);
        R_IRQ_ENABLE:    return 32'(irq_enable);
        R_GROUP_CFG:     return gcfg_word(gcfg[index]);
        R_DEV_LIMIT:     return 32'(gcfg[index].dev_limit);
        R_TIMEOUT:       return 32'(gcfg[index].timeout);
        R_RANGE_MIN:     return 32'(signed'(gcfg[index].range_min));
        R_RANGE_MAX:     return 32'(signed'(gcfg[index].range_max));
        R_DRIFT_WARN:    return 32'(gcfg[index].drift_warn);
        R_DRIFT_LIMIT:   return 32'(gcfg[index].drift_limit);
        R_RESULT_VALUE:  return 32'(signed'(result[index].value));
        R_RESULT_STATUS: return result_status_word(result[index]);
        R_CHAN_STATUS:   return chan_status_word(index);
        R_DRIFT_LO: begin
          estimate = 64'(drift[index]);
          return estimate[31:0];
        end
        R_DRIFT_HI: begin
          estimate = 64'(drift[index]);
          return estimate[63:32];
        end
        R_CHAN_SAMPLE:   return 32'(signed'(sample[index]));
        default: begin
          error = 1'b1;
          return '0;
        end
      endcase
    endfunction

    function bit signed_fits(logic [31:0] word);
      return (word[31:SAMPLE_W-1] == '0) || (word[31:SAMPLE_W-1] == '1);
    endfunction

    // PSLVERR of a write in the current cycle
    function bit write_error(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                             logic [APB_STRB_W-1:0] strb);
      int unsigned index;
      reg_e        which;
      which = decode(addr, index);
      if (which == R_NONE || strb != '1) return 1'b1;
      case (which)
        R_CTRL:         return data[31:2] != '0;
        R_FRAME_PERIOD: return data > PERIOD_REG_MAX || data < PERIOD_REG_MIN;
        R_PRESCALE:     return data[31:PRESCALE_W] != '0;
        R_CHAN_ENABLE:  return (data & ~channel_mask()) != '0;
        R_GROUP_ENABLE: return (data & ~group_mask()) != '0;
        R_CHAN_CLEAR:   return (data & ~channel_mask()) != '0;
        R_FAULT_RECORD: return (data & ~FAULT_CLEAR) != '0;
        R_IRQ_STATUS:   return data[31:IRQ_W] != '0;
        R_IRQ_ENABLE:   return data[31:IRQ_W] != '0;
        R_GROUP_CFG:    return data[31:9] != '0 || data[3:0] == 4'd0;
        R_DEV_LIMIT:    return data[31:LIMIT_W] != '0;
        R_TIMEOUT:      return data[31:AGE_W] != '0;
        R_RANGE_MIN:    return !signed_fits(data);
        R_RANGE_MAX:    return !signed_fits(data);
        R_DRIFT_WARN:   return data[31:LIMIT_W] != '0;
        R_DRIFT_LIMIT:  return data[31:LIMIT_W] != '0;
        R_CHAN_STATUS:  return data[31:CSTAT_STICKY_W] != '0;
        default:        return 1'b1;
      endcase
    endfunction

    // Written out, because one simulator sorts a longint queue as unsigned
    function longint median3(longint a, longint b, longint c);
      if ((a <= b && b <= c) || (c <= b && b <= a)) return b;
      if ((b <= a && a <= c) || (c <= a && a <= b)) return a;
      return c;
    endfunction

    // ========================================================================
    // Vote of one group
    // ========================================================================
    function void vote_group(int unsigned g, ref bya_voter_sample_t snap_value[CHANNELS_MAX],
                             ref bit snap_error[CHANNELS_MAX], ref int snap_age[CHANNELS_MAX]);
      group_cfg_t cfg;
      group_work_t     w;
      bit              usable   [GROUP_CHANNELS];
      bit              disagree [GROUP_CHANNELS];
      bit              agreeing [GROUP_CHANNELS];
      longint          value    [GROUP_CHANNELS];
      longint          picked   [GROUP_CHANNELS];
      longint          low;
      longint          high;
      longint          vote;
      longint          limit;
      longint          dev;
      longint          target;
      longint          diff;
      bit              valid;
      bit              degraded;
      bit              failed;
      bit              drift_ok;
      int              count;

      cfg       = gcfg_shadow[g];
      limit     = longint'(cfg.dev_limit);
      w.enabled = group_enable_shadow[g];

      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        int unsigned ch;
        ch                 = g * GROUP_CHANNELS + c;
        w.latched[c]       = latched[ch];
        w.cause_persist[c] = cause_persist[ch];
        w.cause_drift[c]   = cause_drift[ch];
        w.persist_count[c] = persist_count[ch];
        w.drift[c]         = drift[ch];
        w.sticky[c]        = '0;
        w.latch_persist[c] = 1'b0;
        w.latch_drift[c]   = 1'b0;
        w.drift_warn[c]    = 1'b0;
      end

      // Disabled group: bubble
      if (!w.enabled) seen_bubbles++;
      if (!w.enabled) begin
        w.result       = '0;
        w.result.value = result[g].value;
        w.failed       = 1'b0;
        work[g]        = w;
        return;
      end

      // Usable channels
      count = 0;
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        int unsigned ch;
        bit          cond_disabled;
        bit          cond_stale;
        bit          cond_range;
        ch = g * GROUP_CHANNELS + c;
        value[c] = longint'(signed'(snap_value[ch].value));
        cond_disabled = !chan_enable_shadow[ch];
        cond_stale = snap_age[ch] >= int'(cfg.timeout);
        cond_range    = value[c] < longint'(signed'(cfg.range_min)) ||
                        value[c] > longint'(signed'(cfg.range_max));
        w.sticky[c][CSTAT_ERROR] = snap_error[ch];
        w.sticky[c][CSTAT_STALE] = cond_stale;
        w.sticky[c][CSTAT_RANGE] = cond_range;
        w.sticky[c][CSTAT_DISABLED] = cond_disabled;
        w.sticky[c][CSTAT_LATCHED_OUT] = w.latched[c];
        usable[c] = !cond_disabled && !w.latched[c] && !snap_error[ch] && !cond_stale && !cond_range;
        disagree[c] = 1'b0;
        agreeing[c] = 1'b0;
        if (usable[c]) begin
          picked[count] = value[c];
          count++;
        end
      end

      // Result
      vote     = longint'(signed'(result[g].value));
      valid    = 1'b0;
      degraded = 1'b0;
      failed   = 1'b0;
      drift_ok = 1'b0;
      case (count)
        3: begin
          vote  = median3(picked[0], picked[1], picked[2]);
          valid = 1'b1;
        end
        2: begin
          low  = (picked[0] < picked[1]) ? picked[0] : picked[1];
          high = (picked[0] < picked[1]) ? picked[1] : picked[0];
          diff = high - low;
          if (diff <= limit) begin
            vote     = low + ((high - low) >>> 1);
            valid    = 1'b1;
            drift_ok = 1'b1;
          end else begin
            failed = 1'b1;
          end
        end
        1: begin
          if (cfg.single_ok) begin
            vote     = picked[0];
            valid    = 1'b1;
            degraded = 1'b1;
          end else begin
            failed = 1'b1;
          end
        end
        default: failed = 1'b1;
      endcase

      // Agreement
      if (count == 3) begin
        int agree_count;
        agree_count = 0;
        for (int c = 0; c < GROUP_CHANNELS; c++) begin
          dev         = value[c] - vote;
          disagree[c] = dev > limit || dev < -limit;
          agreeing[c] = !disagree[c];
          if (agreeing[c]) agree_count++;
          w.sticky[c][CSTAT_DISAGREE] = disagree[c];
        end
        drift_ok = agree_count >= 2;
      end else begin
        for (int c = 0; c < GROUP_CHANNELS; c++) begin
          agreeing[c] = usable[c] && (count == 1 || drift_ok);
        end
      end

      // Persistence, drift and latch-out
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        int unsigned ch;
        bit          incremented;
        ch          = g * GROUP_CHANNELS + c;
        incremented = 1'b0;
        if (chan_enable_shadow[ch] && !w.latched[c] && (!usable[c] || disagree[c])) begin
          if (w.persist_count[c] < 15) w.persist_count[c]++;
          incremented = 1'b1;
        end else if (usable[c] && agreeing[c]) begin
          w.persist_count[c] = 0;
        end
        w.latch_persist[c] = incremented && w.persist_count[c] >= int'(cfg.persist);

        if (usable[c] && drift_ok) begin
          longint warn_at;
          longint limit_at;
          dev                           = value[c] - vote;
          target                        = dev <<< DRIFT_FRAC_W;
          diff                          = target - w.drift[c];
          w.drift[c]                    = w.drift[c] + (diff >>> cfg.drift_shift);
          warn_at                       = longint'(cfg.drift_warn) <<< DRIFT_FRAC_W;
          limit_at                      = longint'(cfg.drift_limit) <<< DRIFT_FRAC_W;
          w.drift_warn[c]               = w.drift[c] > warn_at || w.drift[c] < -warn_at;
          w.latch_drift[c]              = w.drift[c] > limit_at || w.drift[c] < -limit_at;
          w.sticky[c][CSTAT_DRIFT_WARN] = w.drift_warn[c];
        end

        if (w.latch_persist[c] || w.latch_drift[c]) begin
          w.latched[c] = 1'b1;
          if (w.latch_persist[c]) w.cause_persist[c] = 1'b1;
          if (w.latch_drift[c]) w.cause_drift[c] = 1'b1;
        end
      end

      if (verbose) begin
        $display("MODEL group %0d values %0d %0d %0d usable %b%b%b vote %0d valid %b fail %b", g,
                 value[0], value[1], value[2], usable[2], usable[1], usable[0], vote, valid,
                 failed);
        for (int c = 0; c < GROUP_CHANNELS; c++) begin
          $display("MODEL   channel %0d age %0d sticky %b count %0d drift %0d latched %b", c,
                   snap_age[g*GROUP_CHANNELS+c], w.sticky[c], w.persist_count[c], w.drift[c],
                   w.latched[c]);
        end
      end

      seen_usable[count]++;
      if (count == 2 && failed) seen_pair_fail++;
      if (degraded) seen_degraded++;
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        if (disagree[c]) seen_disagree++;
        if (w.latch_persist[c]) seen_persist++;
        if (w.latch_drift[c]) seen_drift_latch++;
        if (w.latch_persist[c] && w.latch_drift[c]) seen_both_causes++;
        if (w.drift_warn[c]) seen_drift_warn++;
        if (usable[c] && drift_ok) seen_drift_update++;
      end

      w.result.disagree = {disagree[2], disagree[1], disagree[0]};
      w.result.usable   = {usable[2], usable[1], usable[0]};
      w.result.fail     = failed;
      w.result.degraded = degraded;
      w.result.valid    = valid;
      w.result.value    = SAMPLE_W'(vote);
      w.failed          = failed;
      work[g]           = w;
    endfunction

    // ========================================================================
    // One clock cycle
    // ========================================================================
    function void step();
      bit                                     age_tick;
      bit                                     raised;
      bit                                     accepted;
      bit                                     write_ok;
      int unsigned                            index;
      reg_e                                   which;
      logic              [              31:0] data;
      logic              [         IRQ_W-1:0] irq_set;
      logic              [         IRQ_W-1:0] irq_clear;
      logic              [CSTAT_STICKY_W-1:0] sticky_clear        [CHANNELS_MAX];
      bit                                     fault_clear;
      logic              [              31:0] clear_write;
      bya_voter_sample_t                      snap_value          [CHANNELS_MAX];
      bit                                     snap_error          [CHANNELS_MAX];
      int                                     snap_age            [CHANNELS_MAX];
      int unsigned                            next_timer;
      int unsigned                            next_prescale_count;
      int unsigned                            next_frame_step;

      // Write decode
      write_ok = in_apb_access && in_apb_write &&
          !write_error(in_apb_addr, in_apb_wdata, in_apb_strb);
      which = write_ok ? decode(in_apb_addr, index) : R_NONE;
      data = in_apb_wdata;
      irq_set = '0;
      irq_clear = (which == R_IRQ_STATUS) ? IRQ_W'(data) : '0;
      fault_clear = (which == R_FAULT_RECORD) && data[FAULT_VALID];
      clear_write = (which == R_CHAN_CLEAR) ? data : '0;
      for (int c = 0; c < CHANNELS_MAX; c++) sticky_clear[c] = '0;
      if (which == R_CHAN_STATUS) sticky_clear[index] = CSTAT_STICKY_W'(data);

      // Age prescaler and capture
      age_tick            = prescale_count >= prescale;
      next_prescale_count = age_tick ? 0 : prescale_count + 1;
      for (int c = 0; c < CHANNELS_MAX; c++) begin
        if (c < channels && in_sample[c].valid) begin
          snap_value[c].value = in_sample[c].value;
          snap_error[c]       = in_sample[c].error;
          snap_age[c]         = 0;
        end else begin
          snap_value[c].value = sample[c];
          snap_error[c]       = sample_error[c];
          snap_age[c]         = (age_tick && age[c] < AGE_MAX) ? age[c] + 1 : age[c];
        end
        snap_value[c].valid = 1'b0;
        snap_value[c].error = snap_error[c];
      end

      // Ticks
      raised             = enable && (tick_external ? in_frame_sync : timer >= frame_period);
      next_timer         = (enable && !tick_external) ? (raised ? 0 : timer + 1) : 0;
      accepted           = raised && frame_step == 0;
      last_tick_accepted = accepted;
      last_tick_dropped  = raised && !accepted;
      if (raised && !accepted) begin
        overrun_count++;
        irq_set[IRQ_OVERRUN] = 1'b1;
        ticks_dropped++;
      end

      // Sticky clears ahead of the commits, so that a set in the same cycle wins
      for (int c = 0; c < CHANNELS_MAX; c++) sticky[c] &= ~sticky_clear[c];
      sticky_clear_now = sticky_clear;

      // Commits of the frame in flight
      // Step s works out cycle T + s, and what it changes holds from the next
      // cycle, so a change due in T + n is made at step n - 1.
      fault_taken      = 1'b0;
      next_frame_step  = 0;
      if (frame_step != 0) begin
        int g;
        g = int'(frame_step) - int'(COMMIT_DELAY - 1);
        if (g >= 0 && g < int'(groups) && work[g].enabled) commit_group(g, irq_set, fault_clear);
        if (frame_step == groups + DONE_DELAY - 1) begin
          for (int k = 0; k < groups; k++) result[k] = work[k].result;
          fail = work_fail;
          frame_count++;
          frames_done++;
          irq_set[IRQ_FRAME_DONE] = 1'b1;
          if (work_fail) irq_set[IRQ_GROUP_FAIL] = 1'b1;
        end
        if (frame_step < groups + DONE_DELAY) next_frame_step = frame_step + 1;
      end

      // Fault record clear, unless a latch-out above took the record
      if (fault_clear && !fault_taken) begin
        fault_record = '0;
        fault_frame  = '0;
      end

      // Interrupt clears, set events win
      if ((irq_clear & irq_set) != '0) seen_set_and_clear++;
      if (fault_clear && fault_taken) seen_set_and_clear++;
      irq_status = (irq_status & ~irq_clear) | irq_set;

      // Capture update
      for (int c = 0; c < CHANNELS_MAX; c++) begin
        sample[c]       = snap_value[c].value;
        sample_error[c] = snap_error[c];
        age[c]          = snap_age[c];
      end
      prescale_count = next_prescale_count;
      timer          = next_timer;

      // Accepted tick: shadows, clears and the vote
      if (accepted) begin
        chan_enable_shadow  = chan_enable;
        group_enable_shadow = group_enable;
        for (int g = 0; g < GROUPS_MAX; g++) gcfg_shadow[g] = gcfg[g];
        for (int c = 0; c < channels; c++) begin
          if (pending_clear[c]) begin
            seen_clears++;
            latched[c]       = 1'b0;
            cause_persist[c] = 1'b0;
            cause_drift[c]   = 1'b0;
            persist_count[c] = 0;
            drift[c]         = 0;
          end
        end
        pending_clear = clear_write;
        work_fail     = 1'b0;
        for (int g = 0; g < groups; g++) begin
          vote_group(g, snap_value, snap_error, snap_age);
          if (work[g].failed) work_fail = 1'b1;
        end
        work_frame_number = frame_count + 32'd1;
        next_frame_step   = 1;
      end else begin
        pending_clear |= clear_write;
      end
      frame_step = next_frame_step;

      // Register writes
      case (which)
        R_CTRL: begin
          enable        = data[CTRL_ENABLE];
          tick_external = data[CTRL_TICK_SRC];
        end
        R_FRAME_PERIOD: frame_period = data;
        R_PRESCALE:     prescale = data;
        R_CHAN_ENABLE:  chan_enable = data;
        R_GROUP_ENABLE: group_enable = data;
        R_IRQ_ENABLE:   irq_enable = IRQ_W'(data);
        R_GROUP_CFG: begin
          gcfg[index].persist     = data[GCFG_PERSIST_LSB+:PERSIST_W];
          gcfg[index].drift_shift = data[GCFG_SHIFT_LSB+:SHIFT_W];
          gcfg[index].single_ok   = data[GCFG_SINGLE_OK];
        end
        R_DEV_LIMIT:    gcfg[index].dev_limit = LIMIT_W'(data);
        R_TIMEOUT:      gcfg[index].timeout = AGE_W'(data);
        R_RANGE_MIN:    gcfg[index].range_min = SAMPLE_W'(data);
        R_RANGE_MAX:    gcfg[index].range_max = SAMPLE_W'(data);
        R_DRIFT_WARN:   gcfg[index].drift_warn = LIMIT_W'(data);
        R_DRIFT_LIMIT:  gcfg[index].drift_limit = LIMIT_W'(data);
        default:        ;
      endcase
    endfunction

    // Channel state, sticky bits, interrupts and fault record of group g
    function void commit_group(int g, ref logic [IRQ_W-1:0] irq_set, input bit fault_clear);
      group_work_t w;
      bit          recorded;
      w        = work[g];
      recorded = 1'b0;
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        int unsigned ch;
        ch                = g * GROUP_CHANNELS + c;
        latched[ch]       = w.latched[c];
        cause_persist[ch] = w.cause_persist[c];
        cause_drift[ch]   = w.cause_drift[c];
        persist_count[ch] = w.persist_count[c];
        drift[ch]         = w.drift[c];
        sticky[ch] |= w.sticky[c];
        if (w.drift_warn[c]) irq_set[IRQ_DRIFT_WARN] = 1'b1;
        if (w.latch_persist[c] || w.latch_drift[c]) begin
          irq_set[IRQ_LATCH_OUT] = 1'b1;
          latch_outs++;
          if (!recorded && (!fault_record[FAULT_VALID] || fault_clear)) begin
            fault_record                                   = '0;
            fault_record[FAULT_VALID]                      = 1'b1;
            fault_record[FAULT_CHANNEL_LSB+:CHANNEL_IDX_W] = CHANNEL_IDX_W'(ch);
            fault_record[FAULT_CAUSE_PERSIST]              = w.latch_persist[c];
            fault_record[FAULT_CAUSE_DRIFT]                = w.latch_drift[c];
            fault_frame                                    = work_frame_number;
            seen_fault_records++;
            recorded = 1'b1;
          end
        end
      end
      if (recorded) fault_taken = 1'b1;
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        if ((w.sticky[c] & sticky_clear_now[g*GROUP_CHANNELS+c]) != '0) seen_set_and_clear++;
      end
    endfunction

  endclass

endpackage
