// ============================================================================
// bya_seq_core.sv : sequence-driven core for directed top-level tests
// ============================================================================

module bya_seq_core
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_fetch_req_t;
  import bya_pkg::bya_data_req_t;
  import bya_pkg::bya_core_in_t;
  import bya_pkg::bya_restore_t;
  import bya_tb_pkg::*;
#(
    parameter bit IS_CHECKER = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  bya_core_in_t     core_in_i,
    input  bya_restore_t     restore_i,
    output bya_commit_beat_t commit_o,
    output bya_fetch_req_t   fetch_req_o,
    output bya_data_req_t    data_req_o
);

  // ==========================================================================
  // Program and fault injection
  // ==========================================================================
  typedef enum logic [3:0] {
    S_NEXT,
    S_GAP,
    S_FREQ,
    S_FWAIT,
    S_DREQ,
    S_DWAIT,
    S_BEAT,
    S_WFI,
    S_HUNG,
    S_DONE
  } state_e;

  typedef enum logic [3:0] {
    INJ_COMMIT,
    INJ_LOAD,
    INJ_REGISTER,
    INJ_HANG,
    INJ_REQUEST,
    INJ_ADDRESS,
    INJ_REQUEST_SIZE,
    INJ_REQUEST_DIRECTION,
    INJ_FETCH
  } inject_kind_e;

  typedef struct {
    inject_kind_e kind;
    int unsigned  at_instr;
    int unsigned  image_index;
    logic [31:0]  mask;
    int unsigned  min_rewinds;
  } inject_t;

  typedef struct {
    int unsigned instr;
    int unsigned index;
    logic [31:0] value;
  } undo_t;

  seq_op_t                 program_ops         [          $];
  inject_t                 injections          [          $];
  bit                      fetch_enable;
  int                      error_count;
  bit                      expect_access_fault;
  bit                      check_device_loads;
  int unsigned             rewind_count;
  int unsigned             access_faults;
  int unsigned             wrong_fetch_words;

  // Instruction words a test has placed in memory, by PC
  logic             [31:0] program_words       [logic         [31:0]];

  // ==========================================================================
  // Architectural state
  // ==========================================================================
  logic             [31:0] image               [IMAGE_WORDS];
  logic             [31:0] clean_image         [IMAGE_WORDS];
  undo_t                   undo_log            [          $];
  bya_commit_beat_t        beats               [          $];

  state_e                  state;
  int unsigned             retired_count;
  int unsigned             op_index;
  int                      handler_step;
  int unsigned             gap_left;
  logic             [31:0] fetch_pc;
  logic             [31:0] load_value;
  logic             [31:0] clean_load_value;
  logic             [31:0] request_mask;
  logic             [31:0] address_mask;
  logic             [ 1:0] request_size_mask;
  logic                    request_direction_flip;
  logic             [31:0] fetch_mask;
  logic             [31:0] word_difference;
  bit                      restore_seen;
  bit                      at_boundary;
  bit                      rewind_failed;

  bya_commit_beat_t        beat_q;
  logic                    fetch_valid_q;
  logic             [31:0] fetch_addr_q;
  bya_data_req_t           data_req_q;

  // ==========================================================================
  // Test interface
  // ==========================================================================
  function automatic void load_program(seq_op_t ops[$], bit with_fetch);
    program_ops = ops;
    program_ops.push_back(op_wfi());
    fetch_enable = with_fetch;
  endfunction

  function automatic void corrupt_register(int unsigned at_instr, int unsigned image_index,
                                           logic [31:0] xor_mask);
    injections.push_back('{INJ_REGISTER, at_instr, image_index, xor_mask, 0});
  endfunction

  function automatic void corrupt_commit(int unsigned at_instr, logic [31:0] xor_mask);
    injections.push_back('{INJ_COMMIT, at_instr, 0, xor_mask, 0});
  endfunction

  function automatic void corrupt_load(int unsigned at_instr, logic [31:0] xor_mask);
    injections.push_back('{INJ_LOAD, at_instr, 0, xor_mask, 0});
  endfunction

  // Address of a data request only; the commit keeps the program's address
  function automatic void corrupt_request(int unsigned at_instr, logic [31:0] xor_mask,
                                          int unsigned rewinds = 0);
    injections.push_back('{INJ_REQUEST, at_instr, 0, xor_mask, rewinds});
  endfunction

  // Size of a data request only; the commit keeps the program's size
  function automatic void corrupt_request_size(int unsigned at_instr, logic [1:0] size_xor,
                                               int unsigned rewinds = 0);
    injections.push_back('{INJ_REQUEST_SIZE, at_instr, 0, 32'(size_xor), rewinds});
  endfunction

  // Direction of a data request only: a store asks as a load or a load as a
  // store, and the commit keeps the program's direction
  function automatic void corrupt_request_direction(int unsigned at_instr, int unsigned rewinds = 0);
    injections.push_back('{INJ_REQUEST_DIRECTION, at_instr, 0, '0, rewinds});
  endfunction

  // Fetch address of an instruction. Every core that receives a word other
  // than the one the test placed at the PC executes the program's
  // instruction with its result XORed by the difference of the two words.
  function automatic void corrupt_fetch(int unsigned at_instr, logic [31:0] xor_mask,
                                        int unsigned rewinds = 0);
    injections.push_back('{INJ_FETCH, at_instr, 0, xor_mask, rewinds});
  endfunction

  function automatic void set_program_word(logic [31:0] pc, logic [31:0] word);
    program_words[pc] = word;
  endfunction

  // Address of a load or store, in its request and its commit, as from a
  // corrupted base register
  function automatic void corrupt_address(int unsigned at_instr, logic [31:0] xor_mask,
                                          int unsigned rewinds = 0);
    injections.push_back('{INJ_ADDRESS, at_instr, 0, xor_mask, rewinds});
  endfunction

  function automatic void corrupt_commit_rerun(int unsigned at_instr, logic [31:0] xor_mask,
                                               int unsigned rewinds = 1);
    injections.push_back('{INJ_COMMIT, at_instr, 0, xor_mask, rewinds});
  endfunction

  function automatic void hang_at(int unsigned at_instr);
    injections.push_back('{INJ_HANG, at_instr, 0, '0, 0});
  endfunction

  // Hang that waits for a re-execution after the given number of restores
  function automatic void hang_at_rerun(int unsigned at_instr, int unsigned rewinds = 1);
    injections.push_back('{INJ_HANG, at_instr, 0, '0, rewinds});
  endfunction

  function automatic int unsigned retired();
    return retired_count;
  endfunction

  function automatic bit finished();
    return state == S_DONE;
  endfunction

  function automatic bit idle_after_wfi();
    return state == S_WFI || state == S_DONE;
  endfunction

  function automatic logic [31:0] image_word(int unsigned index);
    return image[index];
  endfunction

  // ==========================================================================
  // Instruction building
  // ==========================================================================
  function automatic logic [31:0] current_pc();
    if (handler_step >= 0) return HANDLER_BASE + 32'(handler_step) * 4;
    return op_pc(op_index);
  endfunction

  function automatic logic [31:0] src_value(logic [6:0] src);
    return (src == 0) ? 32'd0 : image[src];
  endfunction

  function automatic bya_commit_beat_t blank_beat(logic [31:0] pc, logic [31:0] next_pc);
    bya_commit_beat_t beat;
    beat         = '0;
    beat.valid   = 1'b1;
    beat.pc      = pc;
    beat.next_pc = next_pc;
    return beat;
  endfunction

  function automatic bit take_injection(inject_kind_e kind, output logic [31:0] mask,
                                        output int unsigned image_index);
    foreach (injections[i]) begin
      if (injections[i].kind == kind && injections[i].at_instr == retired_count &&
          rewind_count >= injections[i].min_rewinds) begin
        mask        = injections[i].mask;
        image_index = injections[i].image_index;
        injections.delete(i);
        return 1'b1;
      end
    end
    mask        = '0;
    image_index = 0;
    return 1'b0;
  endfunction

  // Trap entry: mepc, mcause, mtval, then mstatus on the last beat
  function automatic void build_trap(logic [31:0] cause, logic [31:0] tval, bit is_interrupt);
    bya_commit_beat_t beat;
    logic [31:0] pc;
    logic [31:0] status;
    pc            = current_pc();
    status        = image[IMG_MSTATUS];
    status        = (status & ~32'h0000_0088) | (status[3] ? 32'h80 : 32'h0) | 32'h0000_1800;
    beat          = blank_beat(pc, HANDLER_BASE);
    beat.last     = 1'b0;
    beat.rd_valid = 1'b1;
    beat.rd_index = IMG_MEPC;
    beat.rd_value = pc;
    beats.push_back(beat);
    beat.rd_index = IMG_MCAUSE;
    beat.rd_value = cause;
    beats.push_back(beat);
    beat.rd_index = IMG_MTVAL;
    beat.rd_value = tval;
    beats.push_back(beat);
    beat.rd_index  = IMG_MSTATUS;
    beat.rd_value  = status;
    beat.last      = 1'b1;
    beat.trap      = 1'b1;
    beat.interrupt = is_interrupt;
    beats.push_back(beat);
  endfunction

  function automatic logic [31:0] irq_cause(logic [IRQ_W-1:0] irq);
    if (irq[2]) return 32'h8000_000B;
    if (irq[0]) return 32'h8000_0003;
    return 32'h8000_0007;
  endfunction

  // Handler: bump mepc past a faulting instruction, two scratch writes, mret
  function automatic void build_handler_step();
    bya_commit_beat_t beat;
    logic [31:0] pc;
    logic [31:0] status;
    pc = current_pc();
    if (handler_step == HANDLER_LEN) begin
      status = image[IMG_MSTATUS];
      status = (status & ~32'h0000_0088) | (status[7] ? 32'h8 : 32'h0) | 32'h80;
      beat = blank_beat(pc, image[IMG_MEPC]);
      beat.rd_valid = 1'b1;
      beat.rd_index = IMG_MSTATUS;
      beat.rd_value = status;
    end else if (handler_step == 0) begin
      beat = blank_beat(pc, pc + 4);
      beat.rd_valid = 1'b1;
      beat.rd_index = IMG_MEPC;
      beat.rd_value = image[IMG_MCAUSE][31] ? image[IMG_MEPC] : image[IMG_MEPC] + 4;
    end else begin
      beat = blank_beat(pc, pc + 4);
      beat.rd_valid = 1'b1;
      beat.rd_index = 7'd31;
      beat.rd_value = image[31] + 32'h0101_0101;
    end
    beat.last = 1'b1;
    beats.push_back(beat);
  endfunction

  function automatic void build_op(seq_op_t op);
    bya_commit_beat_t beat;
    logic [31:0] pc;
    pc = current_pc();
    beat = blank_beat(pc, pc + 4);
    beat.last = 1'b1;
    case (op.kind)
      OP_ALU: begin
        beat.rd_valid = (op.rd != 0);
        beat.rd_index = op.rd;
        beat.rd_value = op.imm + src_value(op.src);
      end
      OP_IRQ_ENABLE: begin
        beat.rd_valid = 1'b1;
        beat.rd_index = IMG_MSTATUS;
        beat.rd_value = image[IMG_MSTATUS] | 32'h8;
      end
      OP_LOAD: begin
        beat.rd_valid  = (op.rd != 0);
        beat.rd_index  = op.rd;
        beat.rd_value  = load_value;
        beat.mem_valid = 1'b1;
        beat.mem_size  = op.size;
        beat.mem_addr  = op.addr ^ address_mask;
      end
      OP_STORE: begin
        beat.mem_valid = 1'b1;
        beat.mem_write = 1'b1;
        beat.mem_size  = store_size(op.wstrb);
        beat.mem_addr  = store_addr(op.addr ^ address_mask, op.wstrb);
        beat.mem_wdata = op.imm + src_value(op.src);
        beat.mem_wstrb = op.wstrb;
      end
      OP_WFI:  beat.wfi = (op.src == 0) || (src_value(op.src) == 0);
      OP_CSR_MULTI: begin
        beat.last     = 1'b0;
        beat.rd_valid = 1'b1;
        for (int i = 0; i < 3; i++) begin
          beat.rd_index = op.rd + 7'(i);
          beat.rd_value = op.imm + 32'(i);
          beat.last     = (i == 2);
          beats.push_back(beat);
        end
        return;
      end
      default: ;
    endcase
    beats.push_back(beat);
  endfunction

  function automatic logic [1:0] store_size(logic [3:0] wstrb);
    case (wstrb)
      4'b0001, 4'b0010, 4'b0100, 4'b1000: return 2'd0;
      4'b0011, 4'b1100:                   return 2'd1;
      default:                            return 2'd2;
    endcase
  endfunction

  function automatic logic [31:0] store_addr(logic [31:0] addr, logic [3:0] wstrb);
    logic [1:0] offset;
    offset = 2'd0;
    for (int i = 3; i >= 0; i--) if (wstrb[i]) offset = 2'(i);
    if (store_size(wstrb) == 2'd2) offset = 2'd0;
    return {addr[31:2], offset};
  endfunction

  // Beats of the commit that corrupt_commit alters
  function automatic void apply_commit_injection();
    logic [31:0] mask;
    int unsigned unused;
    if (!take_injection(INJ_COMMIT, mask, unused)) return;
    foreach (beats[i]) begin
      if (beats[i].rd_valid) begin
        beats[i].rd_value ^= mask;
        return;
      end
    end
    if (beats[$].mem_valid && beats[$].mem_write) beats[$].mem_wdata ^= mask;
    else beats[$].next_pc ^= mask;
  endfunction

  // A wrong instruction word changes the result: the first image word, else
  // the store data. An instruction with neither hides it.
  function automatic void apply_word_difference();
    if (word_difference == '0) return;
    foreach (beats[i]) begin
      if (beats[i].rd_valid) begin
        beats[i].rd_value ^= word_difference;
        word_difference = '0;
        return;
      end
    end
    if (beats[$].mem_valid && beats[$].mem_write) beats[$].mem_wdata ^= word_difference;
    word_difference = '0;
  endfunction

  // ==========================================================================
  // Instruction boundary
  // ==========================================================================
  function automatic void start_next();
    logic [31:0] mask;
    int unsigned index;
    seq_op_t op;
    beats.delete();
    if (take_injection(INJ_HANG, mask, index)) begin
      state = S_HUNG;
      return;
    end
    if (take_injection(INJ_REGISTER, mask, index)) image[index] ^= mask;
    if (!take_injection(INJ_REQUEST, request_mask, index)) request_mask = '0;
    if (!take_injection(INJ_ADDRESS, address_mask, index)) address_mask = '0;
    if (take_injection(INJ_REQUEST_SIZE, mask, index)) request_size_mask = mask[1:0];
    else request_size_mask = '0;
    request_direction_flip = take_injection(INJ_REQUEST_DIRECTION, mask, index);
    if (!take_injection(INJ_FETCH, fetch_mask, index)) fetch_mask = '0;
    if (handler_step < 0 && op_index >= program_ops.size()) begin
      state = S_DONE;
      return;
    end
    if (handler_step < 0 && image[IMG_MSTATUS][3] && |core_in_i.irq) begin
      build_trap(irq_cause(core_in_i.irq), 32'd0, 1'b1);
      apply_commit_injection();
      state = S_BEAT;
      return;
    end
    at_boundary = (handler_step < 0);
    gap_left = (handler_step < 0) ? program_ops[op_index].gap : 0;
    if (gap_left != 0) begin
      state = S_GAP;
      return;
    end
    begin_instruction();
  endfunction

  function automatic void begin_instruction();
    seq_op_t op;
    if (fetch_enable) begin
      fetch_pc = current_pc();
      state    = S_FREQ;
      return;
    end
    after_fetch();
  endfunction

  function automatic void after_fetch();
    seq_op_t op;
    if (handler_step >= 0) begin
      build_handler_step();
      apply_word_difference();
      apply_commit_injection();
      state = S_BEAT;
      return;
    end
    op = program_ops[op_index];
    if (op.kind == OP_LOAD || op.kind == OP_STORE) begin
      state = S_DREQ;
      return;
    end
    build_op(op);
    apply_word_difference();
    apply_commit_injection();
    state = S_BEAT;
  endfunction

  // Retire one beat into both images; the clean image skips injected faults
  function automatic void retire_beat(bya_commit_beat_t beat, logic [31:0] clean_value);
    if (rewind_failed) begin
      $display("ERROR: %m: runs on after a restore that matches no retired point");
      error_count++;
      rewind_failed = 1'b0;
    end
    if (beat.rd_valid) begin
      undo_log.push_back('{retired_count, beat.rd_index, clean_image[beat.rd_index]});
      image[beat.rd_index]       = beat.rd_value;
      clean_image[beat.rd_index] = clean_value;
    end
    if (beat.last) begin
      undo_log.push_back('{retired_count, 0, clean_image[IMG_PC]});
      image[IMG_PC]       = beat.next_pc;
      clean_image[IMG_PC] = beat.next_pc;
    end
  endfunction

  function automatic void advance_after_last(bya_commit_beat_t beat);
    retired_count++;
    if (beat.trap) begin
      handler_step = 0;
      if (!beat.interrupt) access_faults++;
    end else if (handler_step >= 0) begin
      if (handler_step == HANDLER_LEN) begin
        handler_step = -1;
        op_index     = (image[IMG_PC] - PROG_BASE) >> 2;
      end else begin
        handler_step++;
      end
    end else begin
      op_index++;
    end
  endfunction

  // ==========================================================================
  // Rewind to the restored image
  // ==========================================================================
  function automatic bit images_equal();
    for (int i = 0; i < IMAGE_WORDS; i++) if (clean_image[i] !== image[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void rewind();
    logic [31:0] pc;
    rewind_count++;
    while (undo_log.size() != 0 && undo_log[$].instr == retired_count) begin
      clean_image[undo_log[$].index] = undo_log[$].value;
      void'(undo_log.pop_back());
    end
    while (!images_equal()) begin
      if (retired_count == 0) begin
        rewind_failed = 1'b1;
        for (int i = 0; i < IMAGE_WORDS; i++) clean_image[i] = image[i];
        break;
      end
      retired_count--;
      while (undo_log.size() != 0 && undo_log[$].instr == retired_count) begin
        clean_image[undo_log[$].index] = undo_log[$].value;
        void'(undo_log.pop_back());
      end
    end
    pc = image[IMG_PC];
    if (pc >= HANDLER_BASE && pc <= HANDLER_BASE + 4 * HANDLER_LEN) begin
      handler_step = int'((pc - HANDLER_BASE) >> 2);
    end else begin
      handler_step = -1;
      op_index     = (pc - PROG_BASE) >> 2;
    end
  endfunction

  // ==========================================================================
  // Cycle behaviour
  // ==========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    logic running;
    logic beat_taken;
    logic fetch_taken;
    logic data_taken;
    logic [31:0] mask;
    int unsigned index;
    bya_commit_beat_t beat;
    seq_op_t op;

    if (!rst_ni) begin
      for (int i = 0; i < IMAGE_WORDS; i++) image[i] = '0;
      image[IMG_PC]   = RESET_PC;
      image[IMG_MISA] = MISA_RESET;
      clean_image     = image;
      undo_log.delete();
      beats.delete();
      state             = S_NEXT;
      retired_count     = 0;
      op_index          = 0;
      handler_step      = -1;
      gap_left          = 0;
      request_mask      = '0;
      address_mask      = '0;
      request_size_mask = '0;
      request_direction_flip = 1'b0;
      fetch_mask        = '0;
      word_difference   = '0;
      restore_seen      = 1'b0;
      at_boundary       = 1'b0;
      rewind_failed     = 1'b0;
      beat_q        <= '0;
      fetch_valid_q <= 1'b0;
      fetch_addr_q  <= '0;
      data_req_q    <= '0;
    end else begin
      running     = !core_in_i.halt && !restore_i.active;
      beat_taken  = running && beat_q.valid;
      fetch_taken = running && fetch_valid_q && core_in_i.fetch_ready;
      data_taken  = running && data_req_q.valid && core_in_i.data_ready;

      if (restore_i.active) begin
        if (restore_i.write) image[restore_i.index] = restore_i.value;
        beats.delete();
        word_difference = '0;
        restore_seen    = 1'b1;
        state           = S_NEXT;
      end else begin
        if (restore_seen) begin
          restore_seen = 1'b0;
          at_boundary  = 1'b0;
          rewind();
        end

        // An interrupt seen while waiting at a boundary replaces the instruction
        if (at_boundary && (beat_taken || fetch_taken || data_taken)) at_boundary = 1'b0;
        if (at_boundary && (state == S_BEAT || state == S_FREQ || state == S_DREQ ||
                            state == S_GAP) && image[IMG_MSTATUS][3] && |core_in_i.irq) begin
          at_boundary = 1'b0;
          beats.delete();
          build_trap(irq_cause(core_in_i.irq), 32'd0, 1'b1);
          apply_commit_injection();
          state = S_BEAT;
          beat_taken = 1'b0;
        end

        case (state)
          S_NEXT: if (running) start_next();

          S_GAP:
          if (running) begin
            gap_left--;
            if (gap_left == 0) begin_instruction();
          end

          S_FREQ: if (fetch_taken) state = S_FWAIT;

          S_FWAIT:
          if (core_in_i.fetch_rsp_valid) begin
            if (core_in_i.fetch_rsp_err) begin
              build_trap(32'd1, fetch_pc, 1'b0);
              apply_commit_injection();
              state = S_BEAT;
            end else begin
              if (program_words.exists(
                      fetch_pc
                  ) && core_in_i.fetch_rsp_data !== program_words[fetch_pc]) begin
                word_difference = core_in_i.fetch_rsp_data ^ program_words[fetch_pc];
                wrong_fetch_words++;
              end
              after_fetch();
            end
          end

          S_DREQ: if (data_taken) state = S_DWAIT;

          S_DWAIT:
          if (core_in_i.data_rsp_valid) begin
            op = program_ops[op_index];
            if (op.kind == OP_LOAD && core_in_i.data_rsp_err) begin
              if (!expect_access_fault) begin
                $error("%m: unexpected load access fault at 0x%08x", op.addr);
                error_count++;
              end
              build_trap(32'd5, op.addr, 1'b0);
            end else begin
              clean_load_value = extract_load(core_in_i.data_rsp_data, op.size, op.addr[1:0]);
              load_value = clean_load_value;
              if (op.kind == OP_LOAD && take_injection(INJ_LOAD, mask, index)) begin
                load_value ^= mask;
              end
              build_op(op);
            end
            apply_word_difference();
            apply_commit_injection();
            state = S_BEAT;
          end

          S_BEAT:
          if (beat_taken) begin
            beat = beats.pop_front();
            if (beat.mem_valid && !beat.mem_write && beat.rd_valid) begin
              retire_beat(beat, clean_load_value);
            end else begin
              retire_beat(beat, beat.rd_value);
            end
            if (beat.last) begin
              advance_after_last(beat);
              if (beat.wfi) state = S_WFI;
              else start_next();
            end
          end

          S_WFI:
          if (running && |core_in_i.irq) begin
            if (handler_step < 0 && op_index >= program_ops.size()) state = S_DONE;
            else start_next();
          end

          default: ;
        endcase
        if (state == S_WFI && handler_step < 0 && op_index >= program_ops.size()) begin
          state = S_DONE;
        end
      end

      beat_q        <= (state == S_BEAT && beats.size() != 0) ? beats[0] : '0;
      fetch_valid_q <= (state == S_FREQ);
      fetch_addr_q  <= fetch_pc ^ fetch_mask;
      if (state == S_DREQ) begin
        op = program_ops[op_index];
        data_req_q.valid <= 1'b1;
        data_req_q.write <= (op.kind == OP_STORE) ^ request_direction_flip;
        data_req_q.size <= ((op.kind == OP_STORE) ? store_size(
            op.wstrb
        ) : op.size) ^ request_size_mask;
        data_req_q.addr <= ((op.kind == OP_STORE) ? store_addr(
            op.addr ^ address_mask, op.wstrb
        ) : op.addr ^ address_mask) ^ request_mask;
      end else begin
        data_req_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Port outputs
  // ==========================================================================
  logic outputs_enabled;
  assign outputs_enabled = rst_ni && !core_in_i.halt && !restore_i.active;

  always_comb begin
    commit_o          = outputs_enabled ? beat_q : '0;
    fetch_req_o.valid = outputs_enabled && fetch_valid_q;
    fetch_req_o.addr  = fetch_addr_q;
    data_req_o        = data_req_q;
    data_req_o.valid  = outputs_enabled && data_req_q.valid;
  end

endmodule
