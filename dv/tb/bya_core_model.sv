// ============================================================================
// bya_core_model.sv : trace-driven core model on the lockstep port
// ============================================================================

module bya_core_model
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_fetch_req_t;
  import bya_pkg::bya_data_req_t;
  import bya_pkg::bya_core_in_t;
  import bya_pkg::bya_restore_t;
  import bya_tb_pkg::*;
  import bya_core_model_pkg::*;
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
  // Constants
  // ==========================================================================
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned NONE = 32'hFFFF_FFFF;

  // ==========================================================================
  // Test controls and results
  // ==========================================================================
  int                                 error_count = 0;
  bit                                 expect_access_fault = 1'b0;
  bit                                 check_device_loads = 1'b1;
  bit                                 check_restore = 1'b1;
  bit                                 expect_errors = 1'b0;
  logic             [           31:0] device_base = DEV_BASE_RESET;
  logic             [           31:0] device_mask = DEV_MASK_RESET;
  logic             [           31:0] actuator_base = ACT_BASE_RESET;
  logic             [           31:0] actuator_mask = ACT_MASK_RESET;

  int unsigned                        total_commits;
  int unsigned                        stray_count;
  int unsigned                        restore_count;

  // ==========================================================================
  // Trace storage (written by load_trace only)
  // ==========================================================================
  record_t                            trace                          [          $];
  logic             [IMAGE_IDX_W-1:0] write_index                    [          $];
  logic             [       XLEN-1:0] write_value                    [          $];
  logic             [       XLEN-1:0] write_old                      [          $];
  int unsigned                        trace_size = 0;

  // ==========================================================================
  // Fault requests (written by the corrupt tasks)
  // ==========================================================================
  int unsigned                        register_request = 0;
  int unsigned                        register_at;
  logic             [IMAGE_IDX_W-1:0] register_index;
  logic             [       XLEN-1:0] register_mask;
  int unsigned                        commit_request = 0;
  int unsigned                        commit_at;
  logic             [       XLEN-1:0] commit_mask;
  int unsigned                        load_request = 0;
  int unsigned                        load_at;
  logic             [       XLEN-1:0] load_mask;
  int unsigned                        data_req_request = 0;
  int unsigned                        data_req_at;
  logic             [     ADDR_W-1:0] data_req_mask;
  logic             [     SIZE_W-1:0] data_req_size_mask;
  int unsigned                        fetch_req_request = 0;
  int unsigned                        fetch_req_at;
  logic             [     ADDR_W-1:0] fetch_req_mask;

  // ==========================================================================
  // Model state (written by the clocked process only)
  // ==========================================================================
  bya_commit_beat_t                   commit_q;
  bya_fetch_req_t                     fetch_q;
  bya_data_req_t                      data_q;
  bya_commit_beat_t                   commit_d;
  bya_fetch_req_t                     fetch_d;
  bya_data_req_t                      data_d;

  int unsigned                        position;
  bit                                 started;
  bit                                 frozen;
  bit                                 fault_trap;
  bya_commit_beat_t                   beats                          [          $];
  int unsigned                        beat_number;
  logic             [       XLEN-1:0] taint_update                   [IMAGE_WORDS];
  bit                                 taint_touched                  [IMAGE_WORDS];

  int unsigned                        fetch_next;
  int unsigned                        fetch_target;
  int unsigned                        fetch_queue                    [          $];
  bit                                 fetch_error                    [          $];
  logic             [       XLEN-1:0] fetch_word                     [          $];
  int unsigned                        fetch_received;

  bit                                 data_outstanding;
  bit                                 data_done;
  bit                                 data_error;
  logic             [     DATA_W-1:0] data_word;
  logic             [     ADDR_W-1:0] data_addr;

  bit                                 irq_seen;
  bit                                 stray_pending;
  bit                                 quiet_after_restore;

  logic             [       XLEN-1:0] image                          [IMAGE_WORDS];
  logic             [       XLEN-1:0] taint                          [IMAGE_WORDS];

  bit                                 restore_active_q;
  bit                                 restore_done;
  logic             [       XLEN-1:0] restore_image                  [IMAGE_WORDS];
  bit                                 restore_written                [IMAGE_WORDS];

  int unsigned                        register_served = 0;
  int unsigned                        commit_served = 0;
  int unsigned                        load_served = 0;
  int unsigned                        data_req_served = 0;
  int unsigned                        fetch_req_served = 0;
  int unsigned                        wrong_fetch_words = 0;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Beats and requests come from flops, gated only by halt and restore
  always_comb begin
    commit_o          = commit_q;
    fetch_req_o       = fetch_q;
    data_req_o        = data_q;
    commit_o.valid    = commit_q.valid && !core_in_i.halt && !restore_i.active;
    fetch_req_o.valid = fetch_q.valid && !core_in_i.halt && !restore_i.active;
    data_req_o.valid  = data_q.valid && !core_in_i.halt && !restore_i.active;
  end

  // ==========================================================================
  // Test interface
  // ==========================================================================
  function automatic int unsigned retired();
    return position;
  endfunction

  function automatic bit finished();
    return trace_size != 0 && position == trace_size;
  endfunction

  function automatic int unsigned trace_length();
    return trace_size;
  endfunction

  // Interrupt lines the model waits for at its next boundary, or 0
  function automatic logic [IRQ_W-1:0] irq_waiting();
    if (started || frozen || position >= trace_size || irq_seen) return '0;
    return wake_lines();
  endfunction

  // A WFI that the trace leaves without a trap waits for any line enabled in mie
  function automatic bit after_wfi();
    return position != 0 && position < trace_size && trace[position-1].wfi && !trace[position].trap;
  endfunction

  function automatic logic [IRQ_W-1:0] wake_lines();
    logic [XLEN-1:0] enable;
    if (trace[position].trap) return trace[position].irq_line;
    if (!after_wfi()) return '0;
    enable = image[IMG_MIE] ^ taint[IMG_MIE];
    return {enable[11], enable[7], enable[3]};
  endfunction

  task automatic corrupt_register(int unsigned at_instr, int unsigned image_index,
                                  logic [31:0] xor_mask);
    if (image_index == 0 || image_index >= IMAGE_WORDS) begin
      $fatal(1, "%m: image index %0d cannot be corrupted", image_index);
    end
    register_at    = at_instr;
    register_index = IMAGE_IDX_W'(image_index);
    register_mask  = xor_mask;
    register_request++;
  endtask

  task automatic corrupt_commit(int unsigned at_instr, logic [31:0] xor_mask);
    commit_at   = at_instr;
    commit_mask = xor_mask;
    commit_request++;
  endtask

  task automatic corrupt_load(int unsigned at_instr, logic [31:0] xor_mask);
    load_at   = at_instr;
    load_mask = xor_mask;
    load_request++;
  endtask

  // Address or size of the data request of a record. The commit keeps the
  // trace's address and size, and a load takes its lanes from the word that
  // the wrong request read.
  task automatic corrupt_data_request(int unsigned at_instr, logic [31:0] addr_mask,
                                      logic [1:0] size_mask = '0);
    data_req_at        = at_instr;
    data_req_mask      = addr_mask;
    data_req_size_mask = size_mask;
    data_req_request++;
  endtask

  // Fetch address of a record. A core that receives another word than the
  // trace's executes the trace's instruction with its result, or its store
  // data, XORed by the difference of the two words.
  task automatic corrupt_fetch(int unsigned at_instr, logic [31:0] addr_mask);
    fetch_req_at   = at_instr;
    fetch_req_mask = addr_mask;
    fetch_req_request++;
  endtask

  // ==========================================================================
  // Trace loading
  // ==========================================================================
  task automatic load_trace(string path);
    read_trace(path, trace, write_index, write_value, write_old);
    trace_size = trace.size();
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // A test of the model's own checks sets expect_errors, so that the
  // simulator does not stop or fail on the first report
  function automatic void report_error(string message);
    error_count++;
    if (expect_errors) $warning("%m: %s core: %s", IS_CHECKER ? "checker" : "primary", message);
    else $error("%m: %s core: %s", IS_CHECKER ? "checker" : "primary", message);
  endfunction

  function automatic logic [XLEN-1:0] pc_at(int unsigned index);
    if (index < trace_size) return trace[index].pc;
    return trace_size == 0 ? RESET_PC : trace[trace_size-1].next_pc;
  endfunction

  function automatic int unsigned next_fetchable(int unsigned index);
    while (index < trace_size && trace[index].trap) index++;
    return index;
  endfunction

  function automatic bit device_class(logic [ADDR_W-1:0] addr);
    return in_region(addr, device_base, device_mask) ||
        in_region(addr, actuator_base, actuator_mask);
  endfunction

  function automatic logic [XLEN-1:0] source_taint(record_t record);
    return taint[record.source_a] | taint[record.source_b] | taint[record.source_c];
  endfunction

  // Address of the memory instruction at the current position
  function automatic logic [ADDR_W-1:0] access_addr(record_t record);
    return align(record.mem_addr ^ taint[record.source_a], record.mem_size);
  endfunction

  // ==========================================================================
  // Pipeline flush and reset
  // ==========================================================================
  function automatic void flush_pipeline();
    started    = 1'b0;
    fault_trap = 1'b0;
    beats.delete();
    beat_number = 0;
    fetch_queue.delete();
    fetch_error.delete();
    fetch_word.delete();
    fetch_received   = 0;
    fetch_next       = next_fetchable(position);
    fetch_target     = NONE;
    data_outstanding = 1'b0;
    data_done        = 1'b0;
    data_error       = 1'b0;
    irq_seen         = 1'b0;
    foreach (taint_touched[index]) taint_touched[index] = 1'b0;
  endfunction

  function automatic void reset_state();
    position            = 0;
    frozen              = 1'b0;
    stray_pending       = 1'b0;
    quiet_after_restore = 1'b0;
    restore_active_q    = 1'b0;
    restore_done        = 1'b0;
    total_commits       = 0;
    stray_count         = 0;
    restore_count       = 0;
    fault_window        = 1'b0;
    reset_image(image);
    foreach (taint[index]) taint[index] = '0;
    foreach (restore_written[index]) restore_written[index] = 1'b0;
    flush_pipeline();
  endfunction

  // ==========================================================================
  // Restore
  // ==========================================================================
  function automatic bit rewind();
    logic [XLEN-1:0] matched[IMAGE_WORDS];
    int              index;
    index = find_position(trace, write_index, write_value, write_old, image, restore_image,
                          position, matched);
    if (index < 0) return 1'b0;
    image         = matched;
    image[IMG_PC] = pc_at(index);
    position      = index;
    foreach (taint[word]) taint[word] = '0;
    frozen = 1'b0;
    flush_pipeline();
    return 1'b1;
  endfunction

  function automatic bit restore_complete();
    foreach (restore_written[index]) if (!restore_written[index]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void finish_restore();
    if (rewind()) begin
      restore_done        = 1'b1;
      fault_window        = 1'b0;
      stray_pending       = 1'b0;
      quiet_after_restore = 1'b1;
    end else begin
      restore_done = 1'b0;
      frozen       = 1'b1;
      if (check_restore) report_error("restored image matches no position of the trace");
    end
  endfunction

  // ==========================================================================
  // Instruction execution
  // ==========================================================================
  function automatic bya_commit_beat_t blank_beat(logic [XLEN-1:0] pc, logic [XLEN-1:0] next_pc);
    bya_commit_beat_t beat;
    beat         = '0;
    beat.valid   = 1'b1;
    beat.pc      = pc;
    beat.next_pc = next_pc;
    return beat;
  endfunction

  function automatic void set_taint(logic [IMAGE_IDX_W-1:0] word, logic [XLEN-1:0] value);
    taint_update[word]  = value;
    taint_touched[word] = 1'b1;
  endfunction

  // Trap entry that the trace does not hold, after an access fault
  function automatic void start_fault_trap(logic [XLEN-1:0] cause, logic [XLEN-1:0] value);
    bya_commit_beat_t beat;
    logic [XLEN-1:0] status;
    logic [XLEN-1:0] handler;
    logic [XLEN-1:0] pc;
    pc      = pc_at(position);
    status  = image[IMG_MSTATUS] ^ taint[IMG_MSTATUS];
    status  = (status & ~32'h0000_1888) | {24'd0, status[3], 7'd0} | 32'h0000_1800;
    handler = (image[IMG_MTVEC] ^ taint[IMG_MTVEC]) & ~32'd3;
    beats.delete();
    beat = blank_beat(pc, handler);
    beat.rd_valid = 1'b1;
    beat.rd_index = IMG_MEPC;
    beat.rd_value = pc;
    beats.push_back(beat);
    beat.rd_index = IMG_MCAUSE;
    beat.rd_value = cause;
    beats.push_back(beat);
    beat.rd_index = IMG_MTVAL;
    beat.rd_value = value;
    beats.push_back(beat);
    beat.rd_index = IMG_MSTATUS;
    beat.rd_value = status;
    beat.last     = 1'b1;
    beat.trap     = 1'b1;
    beats.push_back(beat);
    fault_trap  = 1'b1;
    started     = 1'b1;
    beat_number = 0;
  endfunction

  function automatic void start_instruction();
    record_t                            record;
    bya_commit_beat_t                   beat;
    logic             [       XLEN-1:0] result_taint;
    logic             [       XLEN-1:0] value;
    logic             [       XLEN-1:0] actual;
    logic             [       XLEN-1:0] store_raw;
    logic             [     ADDR_W-1:0] addr;
    logic             [     DATA_W-1:0] word;
    logic             [     DATA_W-1:0] lanes;
    logic             [       XLEN-1:0] next_pc;
    logic             [IMAGE_IDX_W-1:0] index;
    logic             [       XLEN-1:0] word_taint;
    int                                 last_register;
    bit                                 check;

    record       = trace[position];
    result_taint = source_taint(record);
    next_pc      = record.next_pc;
    word_taint   = '0;
    beats.delete();
    if (!record.trap && fetch_word.size() != 0 && fetch_word[0] !== record.insn) begin
      word_taint = fetch_word[0] ^ record.insn;
    end

    if (load_request != load_served && load_at == position
        && !(record.mem_valid && !record.mem_write)) begin
      report_error($sformatf("load fault requested at record %0d, which is no load", position));
      load_served = load_request;
    end

    // Memory access of this instruction
    if (record.mem_valid) begin
      addr = data_addr;
      if (data_error) begin
        if (!expect_access_fault) begin
          report_error($sformatf(
                       "access fault on %s of 0x%08h at pc 0x%08h",
                       record.mem_write ? "store" : "load",
                       addr,
                       record.pc
                       ));
        end
        start_fault_trap(record.mem_write ? MCAUSE_STORE_FAULT : MCAUSE_LOAD_FAULT, addr);
        return;
      end
      if (!record.mem_write) begin
        word = data_word;
        if (load_request != load_served && load_at == position) begin
          word         = word ^ load_mask;
          load_served  = load_request;
          fault_window = 1'b1;
        end
        lanes = strobe_bits(lane_strobe(addr, record.mem_size));
        check = addr == record.mem_addr && !fault_window &&
            (check_device_loads || !device_class(addr));
        if (check && $isunknown(word & lanes)) begin
          report_error($sformatf(
                       "unknown load data 0x%08h from 0x%08h at pc 0x%08h", word, addr, record.pc));
        end else if (check && (word & lanes) !== (record.mem_data & lanes)) begin
          report_error($sformatf(
                       "load data 0x%08h from 0x%08h at pc 0x%08h, trace 0x%08h",
                       word & lanes,
                       addr,
                       record.pc,
                       record.mem_data & lanes
                       ));
        end
        actual       = load_value(record.insn, addr, word);
        result_taint = actual ^ load_value(record.insn, record.mem_addr, record.mem_data);
      end
    end

    // Result taint by kind
    case (record.kind)
      KIND_JALR: begin
        next_pc      = next_pc ^ taint[record.source_a];
        result_taint = '0;
      end
      KIND_MRET: begin
        next_pc      = next_pc ^ taint[IMG_MEPC];
        result_taint = '0;
      end
      KIND_TRAP: next_pc = next_pc ^ taint[IMG_MTVEC];
      KIND_STORE: result_taint = '0;
      default: ;
    endcase
    if (record.kind inside {KIND_PLAIN, KIND_LOAD}) result_taint = result_taint ^ word_taint;

    // One beat per image write
    for (
        int unsigned write = record.write_first;
        write < record.write_first + record.write_count;
        write++
    ) begin
      index = write_index[write];
      value = write_value[write];
      beat  = blank_beat(record.pc, next_pc);
      if (record.kind == KIND_CSR && index == record.csr && record.csr != '0) begin
        value = value ^ taint[record.source_a];
        set_taint(index, taint[record.source_a]);
      end else if (record.kind == KIND_CSR && index == record.dest) begin
        value = value ^ taint[record.csr];
        set_taint(index, taint[record.csr]);
      end else if (record.kind == KIND_TRAP && index == IMG_MSTATUS) begin
        value = value ^ taint[IMG_MSTATUS];
        set_taint(index, taint[IMG_MSTATUS]);
      end else if (index == record.dest && record.dest != '0) begin
        value = value ^ result_taint;
        set_taint(index, result_taint);
      end else begin
        set_taint(index, '0);
      end
      beat.rd_valid = 1'b1;
      beat.rd_index = index;
      beat.rd_value = value;
      beats.push_back(beat);
    end
    if (beats.size() == 0) beats.push_back(blank_beat(record.pc, next_pc));

    // Flags and memory fields on the last beat
    beat           = beats[beats.size()-1];
    beat.last      = 1'b1;
    beat.trap      = record.trap;
    beat.interrupt = record.interrupt;
    beat.wfi       = record.wfi;
    if (record.mem_valid) begin
      beat.mem_valid = 1'b1;
      beat.mem_write = record.mem_write;
      beat.mem_size  = record.mem_size;
      beat.mem_addr  = addr;
      if (record.mem_write) begin
        store_raw      = (record.mem_data >> (8 * record.mem_addr[1:0]))
                       ^ taint[record.source_b] ^ word_taint;
        store_raw = store_raw & size_mask(record.mem_size);
        beat.mem_wdata = store_raw << (8 * addr[1:0]);
        beat.mem_wstrb = lane_strobe(addr, record.mem_size);
      end
    end
    beats[beats.size()-1] = beat;

    // Commit fault: last register beat, else the store data
    if (commit_request != commit_served && commit_at == position) begin
      last_register = -1;
      foreach (beats[number]) if (beats[number].rd_valid) last_register = number;
      if (last_register >= 0) begin
        beats[last_register].rd_value = beats[last_register].rd_value ^ commit_mask;
      end else if (record.mem_valid && record.mem_write) begin
        beats[beats.size()-1].mem_wdata = beats[beats.size()-1].mem_wdata ^ commit_mask;
      end else begin
        beats[beats.size()-1].rd_value = beats[beats.size()-1].rd_value ^ commit_mask;
      end
      commit_served = commit_request;
      fault_window  = 1'b1;
    end

    started     = 1'b1;
    fault_trap  = 1'b0;
    beat_number = 0;
  endfunction

  function automatic void finish_instruction();
    record_t record;
    total_commits++;
    if (fault_trap) begin
      frozen     = 1'b1;
      started    = 1'b0;
      fault_trap = 1'b0;
      beats.delete();
      return;
    end
    record = trace[position];
    for (
        int unsigned write = record.write_first;
        write < record.write_first + record.write_count;
        write++
    ) begin
      image[write_index[write]] = write_value[write];
    end
    foreach (taint_touched[index]) begin
      if (taint_touched[index]) taint[index] = taint_update[index];
      taint_touched[index] = 1'b0;
    end
    image[IMG_PC] = record.next_pc;
    if (!record.trap) begin
      void'(fetch_queue.pop_front());
      void'(fetch_error.pop_front());
      void'(fetch_word.pop_front());
      fetch_received--;
    end
    position++;
    started   = 1'b0;
    data_done = 1'b0;
    irq_seen  = 1'b0;
    beats.delete();
  endfunction

  function automatic bit ready_to_start();
    record_t record;
    if (started || frozen || position >= trace_size) return 1'b0;
    record = trace[position];
    if (record.trap || after_wfi()) return irq_seen;
    if (fetch_queue.size() == 0 || fetch_received == 0) return 1'b0;
    if (fetch_queue[0] != position) begin
      report_error($sformatf("fetch queue holds record %0d at record %0d", fetch_queue[0], position
                   ));
      return 1'b0;
    end
    if (fetch_error[0]) return 1'b1;
    return !record.mem_valid || data_done;
  endfunction

  // ==========================================================================
  // Clocked behaviour
  // ==========================================================================
  function automatic void check_inputs();
    if ($isunknown(
            {
              core_in_i.halt,
              core_in_i.irq,
              core_in_i.fetch_ready,
              core_in_i.fetch_rsp_valid,
              core_in_i.data_ready,
              core_in_i.data_rsp_valid,
              restore_i.active
            }
        )) begin
      report_error("unknown control input");
    end
    if (core_in_i.fetch_rsp_valid && $isunknown(core_in_i.fetch_rsp_err)) begin
      report_error("unknown fetch response error bit");
    end
    if (core_in_i.data_rsp_valid && $isunknown(core_in_i.data_rsp_err)) begin
      report_error("unknown data response error bit");
    end
    if (restore_i.active && $isunknown({restore_i.write, restore_i.index})) begin
      report_error("unknown restore write");
    end
  endfunction

  // Until its first handshake after a restore the checker can still see stale
  // responses in its delayed bundle, so those are only counted.
  function automatic void stray_response(string channel);
    if (quiet_after_restore) begin
      stray_count++;
    end else if (core_in_i.halt) begin
      stray_count++;
      stray_pending = 1'b1;
    end else begin
      report_error($sformatf("%s response without a request", channel));
    end
  endfunction

  function automatic void step();
    bit          halt;
    bit          presented_commit;
    bit          presented_fetch;
    bit          presented_data;
    int unsigned index;
    record_t     record;

    commit_d = commit_q;
    fetch_d  = fetch_q;
    data_d   = data_q;
    check_inputs();

    // Restore stream
    if (restore_i.active) begin
      if (!restore_active_q) begin
        foreach (restore_image[word]) restore_image[word] = image[word] ^ taint[word];
        restore_image[IMG_PC] = pc_at(position);
        foreach (restore_written[word]) restore_written[word] = 1'b0;
      end
      restore_active_q = 1'b1;
      restore_done     = 1'b0;
      flush_pipeline();
      commit_d = '0;
      fetch_d  = '0;
      data_d   = '0;
      if (restore_i.write) begin
        if (32'(restore_i.index) >= IMAGE_WORDS) begin
          report_error($sformatf("restore index %0d", restore_i.index));
        end else begin
          restore_image[restore_i.index]   = restore_i.value;
          restore_written[restore_i.index] = 1'b1;
        end
      end
      if (restore_complete()) finish_restore();
      plan_fetch();
      return;
    end
    if (restore_active_q) begin
      restore_active_q = 1'b0;
      if (!restore_done) begin
        if (!restore_complete()) report_error("restore ended before every image word was written");
        finish_restore();
      end
      if (restore_done) restore_count++;
    end

    halt             = core_in_i.halt;
    presented_commit = commit_q.valid && !halt;
    presented_fetch  = fetch_q.valid && !halt;
    presented_data   = data_q.valid && !halt;

    if (stray_pending && (presented_commit || presented_fetch || presented_data)) begin
      report_error("core resumed after a response without a request and no restore");
      stray_pending = 1'b0;
    end

    // Fetch response
    if (core_in_i.fetch_rsp_valid) begin
      if (fetch_received < fetch_queue.size()) begin
        index = fetch_queue[fetch_received];
        if (core_in_i.fetch_rsp_err) begin
          fetch_error[fetch_received] = 1'b1;
          if (!expect_access_fault) begin
            report_error($sformatf("fetch access fault at 0x%08h", trace[index].pc));
          end
        end else if (core_in_i.fetch_rsp_data !== trace[index].insn && fault_window && !$isunknown(
                core_in_i.fetch_rsp_data
            )) begin
          wrong_fetch_words++;
        end else if (core_in_i.fetch_rsp_data !== trace[index].insn) begin
          report_error($sformatf(
                       "fetch of 0x%08h returned 0x%08h, trace 0x%08h",
                       trace[index].pc,
                       core_in_i.fetch_rsp_data,
                       trace[index].insn
                       ));
        end
        fetch_word[fetch_received] = core_in_i.fetch_rsp_data;
        fetch_received++;
      end else begin
        stray_response("fetch");
      end
    end

    if ((presented_fetch && core_in_i.fetch_ready) || (presented_data && core_in_i.data_ready)) begin
      quiet_after_restore = 1'b0;
    end

    // Fetch handshake
    if (presented_fetch && core_in_i.fetch_ready) begin
      fetch_queue.push_back(fetch_target);
      fetch_error.push_back(1'b0);
      fetch_word.push_back('0);
      fetch_d.valid = 1'b0;
    end

    // Data response
    if (core_in_i.data_rsp_valid) begin
      if (data_outstanding) begin
        data_outstanding = 1'b0;
        data_done        = 1'b1;
        data_error       = core_in_i.data_rsp_err;
        data_word        = core_in_i.data_rsp_data;
      end else begin
        stray_response("data");
      end
    end

    // Data handshake
    if (presented_data && core_in_i.data_ready) begin
      data_outstanding = 1'b1;
      data_d.valid     = 1'b0;
    end

    // Commit
    if (presented_commit) begin
      if (commit_q.last) begin
        finish_instruction();
      end else begin
        beat_number++;
      end
      commit_d.valid = 1'b0;
    end

    // Register fault at the boundary
    if (!started && register_request != register_served && register_at == position) begin
      taint[register_index] = taint[register_index] ^ register_mask;
      register_served       = register_request;
      fault_window          = 1'b1;
    end

    // Interrupt at a trap boundary or wake-up after WFI
    if (!started && !frozen && position < trace_size && (core_in_i.irq & wake_lines()) != '0) begin
      irq_seen = 1'b1;
    end

    // Next beat
    if (!commit_d.valid) begin
      if (!started && ready_to_start()) begin
        if (!trace[position].trap && fetch_error[0]) begin
          start_fault_trap(MCAUSE_FETCH_FAULT, trace[position].pc);
        end else begin
          start_instruction();
        end
      end
      if (started && beat_number < beats.size()) commit_d = beats[beat_number];
    end

    // Data request of the next instruction
    if (!data_d.valid && !data_outstanding && !data_done && !started && !frozen
        && position < trace_size && trace[position].mem_valid && fetch_queue.size() != 0
        && fetch_received != 0 && fetch_queue[0] == position && !fetch_error[0]) begin
      record       = trace[position];
      data_d.valid = 1'b1;
      data_d.write = record.mem_write;
      data_d.size  = record.mem_size;
      data_d.addr  = access_addr(record);
      data_addr    = data_d.addr;
      if (data_req_request != data_req_served && data_req_at == position) begin
        data_d.addr     = data_d.addr ^ data_req_mask;
        data_d.size     = data_d.size ^ data_req_size_mask;
        data_req_served = data_req_request;
        fault_window    = 1'b1;
      end
    end

    plan_fetch();
  endfunction

  function automatic void plan_fetch();
    if (fetch_d.valid || frozen || fetch_next >= trace_size) return;
    if (fetch_queue.size() >= FETCH_DEPTH) return;
    fetch_target  = fetch_next;
    fetch_next    = next_fetchable(fetch_next + 1);
    fetch_d.valid = 1'b1;
    fetch_d.addr  = trace[fetch_target].pc;
    if (fetch_req_request != fetch_req_served && fetch_req_at == fetch_target) begin
      fetch_d.addr     = fetch_d.addr ^ fetch_req_mask;
      fetch_req_served = fetch_req_request;
      fault_window     = 1'b1;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : clocked
    if (!rst_ni) begin
      reset_state();
      commit_q <= '0;
      fetch_q  <= '0;
      data_q   <= '0;
    end else begin
      step();
      commit_q <= commit_d;
      fetch_q  <= fetch_d;
      data_q   <= data_d;
    end
  end

endmodule
