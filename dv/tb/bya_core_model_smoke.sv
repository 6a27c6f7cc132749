// ============================================================================
// bya_core_model_smoke.sv : two core models on a simple memory
// ============================================================================

module bya_core_model_smoke;
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_fetch_req_t;
  import bya_pkg::bya_data_req_t;
  import bya_pkg::bya_core_in_t;
  import bya_pkg::bya_restore_t;
  import bya_tb_pkg::*;
  import bya_core_model_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned CYCLE_LIMIT = 400_000;
  localparam int unsigned DELAY = 8;
  localparam logic [11:0] CSR_MEPC = 12'h341;

  string            test_name;
  string            program_name;
  bit               expect_model_errors;
  int unsigned      seed;
  int unsigned      halt_percent;
  int unsigned      snapshot_at;
  int unsigned      restore_at;
  int unsigned      corrupt_at;
  int unsigned      corrupt_index;
  string            corrupt_kind;
  int unsigned      inject_fetch;
  int unsigned      inject_load;
  int unsigned      inject_stray;
  int unsigned      inject_error;
  bit               restore_bad;

  // ==========================================================================
  // Clock, reset and models
  // ==========================================================================
  logic             clk;
  logic             rst_n;
  bya_core_in_t     pri_in_q;
  bya_core_in_t     chk_in;
  bya_core_in_t     stagger_q           [DELAY];
  bya_restore_t     restore_q;
  bya_commit_beat_t pri_commit;
  bya_commit_beat_t chk_commit;
  bya_fetch_req_t   pri_fetch;
  bya_fetch_req_t   chk_fetch;
  bya_data_req_t    pri_data;
  bya_data_req_t    chk_data;

  bya_core_model #(
      .IS_CHECKER(1'b0)
  ) u_primary (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .core_in_i  (pri_in_q),
      .restore_i  (restore_q),
      .commit_o   (pri_commit),
      .fetch_req_o(pri_fetch),
      .data_req_o (pri_data)
  );

  bya_core_model #(
      .IS_CHECKER(1'b1)
  ) u_checker (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .core_in_i  (chk_in),
      .restore_i  (restore_q),
      .commit_o   (chk_commit),
      .fetch_req_o(chk_fetch),
      .data_req_o (chk_data)
  );

  assign chk_in = stagger_q[DELAY-1];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Memory
  // ==========================================================================
  logic        [31:0] memory          [logic [29:0]];
  logic        [31:0] undo_addr       [$];
  logic        [31:0] undo_word       [$];
  int unsigned        sensor_reads    [logic [31:0]];
  int unsigned        actuator_writes;

  function automatic void load_image(string path);
    int           fd;
    string        line;
    logic  [31:0] value;
    logic  [31:0] addr;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    addr = '0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (line[0] == "@") begin
        void'($sscanf(line.substr(1, line.len() - 1), "%h", value));
        addr = value << 2;
      end else if ($sscanf(line, "%h", value) == 1) begin
        memory[addr[31:2]] = value;
        addr += 4;
      end
    end
    $fclose(fd);
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    return memory.exists(addr[31:2]) ? memory[addr[31:2]] : 32'h0;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  logic             [31:0] golden              [IMAGE_WORDS];
  logic             [31:0] snapshot            [IMAGE_WORDS];
  bit                      snapshot_taken;
  int unsigned             commits;
  int unsigned             expected_beat;
  int unsigned             beat_mismatches;
  int unsigned             lockstep_mismatches;
  bya_commit_beat_t        primary_beats       [          $];
  int unsigned             primary_cycles      [          $];
  int unsigned             errors;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (expect_model_errors) $display("note: %s", message);
      else $error("%s", message);
    end
  endfunction

  // Beat the trace predicts for the primary's next commit
  function automatic bit trace_beat_matches(bya_commit_beat_t beat);
    int unsigned position;
    int unsigned first;
    int unsigned count;
    position = commits;
    if (position >= u_primary.trace_size) return 1'b0;
    first = u_primary.trace[position].write_first;
    count = u_primary.trace[position].write_count;
    if (beat.pc !== u_primary.trace[position].pc) return 1'b0;
    if (beat.next_pc !== u_primary.trace[position].next_pc) return 1'b0;
    if (beat.last !== (expected_beat + 1 >= count)) return 1'b0;
    if (count != 0) begin
      if (!beat.rd_valid || beat.rd_index !== u_primary.write_index[first+expected_beat])
        return 1'b0;
      if (beat.rd_value !== u_primary.write_value[first+expected_beat]) return 1'b0;
    end
    if (beat.last && beat.mem_valid && beat.mem_write) begin
      if (beat.mem_addr !== u_primary.trace[position].mem_addr) return 1'b0;
      if (beat.mem_wdata !== u_primary.trace[position].mem_data) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Port rules seen from outside
  // ==========================================================================
  bya_fetch_req_t fetch_waiting;
  bya_data_req_t  data_waiting;
  bit             beats_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_waiting = '0;
      data_waiting  = '0;
      beats_open    = 1'b0;
    end else begin
      if (pri_in_q.halt || restore_q.active) begin
        check(!pri_commit.valid && !pri_fetch.valid && !pri_data.valid,
              "primary active under halt or restore");
      end
      if (!pri_in_q.halt && !restore_q.active) begin
        if (fetch_waiting.valid) begin
          check(pri_fetch === fetch_waiting, "fetch request changed before acceptance");
        end
        if (data_waiting.valid) begin
          check(pri_data === data_waiting, "data request changed before acceptance");
        end
        if (beats_open) check(pri_commit.valid, "gap between two beats of one instruction");
        fetch_waiting = pri_fetch.valid && !pri_in_q.fetch_ready ? pri_fetch : '0;
        data_waiting  = pri_data.valid && !pri_in_q.data_ready ? pri_data : '0;
        beats_open    = pri_commit.valid && !pri_commit.last;
      end
      if (restore_q.active) begin
        fetch_waiting = '0;
        data_waiting  = '0;
        beats_open    = 1'b0;
      end
      if (pri_data.valid) check(!pri_commit.valid, "data request beside a commit beat");
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic          [31:0] fetch_pending   [$];
  int unsigned          fetch_delay     [$];
  int unsigned          fetch_count;
  int unsigned          load_count;
  bit                   data_busy;
  int unsigned          data_delay;
  bya_data_req_t        data_held;
  int unsigned          irq_delay;
  int unsigned          restore_step;
  bit                   restore_running;
  int unsigned          cycle;

  always @(posedge clk or negedge rst_n) begin
    bya_core_in_t next_in;
    logic [31:0] word;
    if (!rst_n) begin
      void'($urandom(seed));
      pri_in_q <= '0;
      foreach (stagger_q[stage]) stagger_q[stage] <= '{halt: 1'b1, default: '0};
      restore_q <= '0;
      fetch_pending.delete();
      fetch_delay.delete();
      data_busy       = 1'b0;
      irq_delay       = 0;
      restore_step    = 0;
      restore_running = 1'b0;
      cycle           = 0;
    end else begin
      cycle++;
      next_in = '0;

      // Primary commit stream
      if (pri_commit.valid) begin
        primary_beats.push_back(pri_commit);
        primary_cycles.push_back(cycle);
        if (!trace_beat_matches(pri_commit)) beat_mismatches++;
        expected_beat = pri_commit.last ? 0 : expected_beat + 1;
        if (pri_commit.rd_valid) golden[pri_commit.rd_index] = pri_commit.rd_value;
        if (pri_commit.last) begin
          golden[IMG_PC] = pri_commit.next_pc;
          commits++;
          if (pri_commit.mem_valid && pri_commit.mem_write) begin
            word = read_word(pri_commit.mem_addr);
            undo_addr.push_back(pri_commit.mem_addr);
            undo_word.push_back(word);
            for (int lane = 0; lane < 4; lane++) begin
              if (pri_commit.mem_wstrb[lane]) word[8*lane+:8] = pri_commit.mem_wdata[8*lane+:8];
            end
            memory[pri_commit.mem_addr[31:2]] = word;
            if (in_region(pri_commit.mem_addr, ACT_BASE_RESET, ACT_MASK_RESET)) actuator_writes++;
          end
          if (snapshot_at != 0 && commits == snapshot_at && !snapshot_taken) begin
            snapshot       = golden;
            snapshot_taken = 1'b1;
            undo_addr.delete();
            undo_word.delete();
          end
        end
      end

      // Checker repeats the primary exactly DELAY cycles later
      if (chk_commit.valid) begin
        if (primary_beats.size() == 0) begin
          lockstep_mismatches++;
        end else begin
          if (chk_commit !== primary_beats[0] || cycle != primary_cycles[0] + DELAY) begin
            lockstep_mismatches++;
          end
          void'(primary_beats.pop_front());
          void'(primary_cycles.pop_front());
        end
      end

      // Fetch channel
      if (pri_fetch.valid && pri_in_q.fetch_ready) begin
        fetch_pending.push_back(pri_fetch.addr);
        fetch_delay.push_back(1 + $urandom_range(2));
      end
      foreach (fetch_delay[index]) if (fetch_delay[index] != 0) fetch_delay[index]--;
      if (fetch_pending.size() != 0 && fetch_delay[0] == 0) begin
        fetch_count++;
        next_in.fetch_rsp_valid = 1'b1;
        next_in.fetch_rsp_data  = read_word(fetch_pending.pop_front());
        if (fetch_count == inject_fetch) next_in.fetch_rsp_data[0] ^= 1'b1;
        void'(fetch_delay.pop_front());
      end
      next_in.fetch_ready = $urandom_range(99) < 80;

      // Data channel
      if (pri_data.valid && pri_in_q.data_ready) begin
        check(!data_busy, "second data request outstanding");
        data_busy  = 1'b1;
        data_held  = pri_data;
        data_delay = 1 + $urandom_range(3);
      end else if (data_busy && data_delay != 0) begin
        data_delay--;
      end
      if (data_busy && data_delay == 0) begin
        data_busy              = 1'b0;
        next_in.data_rsp_valid = 1'b1;
        if (!data_held.write) begin
          load_count++;
          next_in.data_rsp_data = read_word(data_held.addr);
          if (load_count == inject_load) next_in.data_rsp_data ^= 32'hFFFF_FFFF;
          if (load_count == inject_error) next_in.data_rsp_err = 1'b1;
          if (in_region(data_held.addr, DEV_BASE_RESET, DEV_MASK_RESET)) begin
            sensor_reads[data_held.addr] = sensor_reads.exists(data_held.addr) ?
                sensor_reads[data_held.addr] + 1 : 1;
          end
        end
      end
      if (inject_stray != 0 && cycle >= inject_stray && !data_busy && !next_in.data_rsp_valid) begin
        next_in.data_rsp_valid = 1'b1;
        inject_stray           = 0;
      end
      next_in.data_ready = $urandom_range(99) < 70;

      // Interrupt lines follow the primary's wait after a random delay
      if (u_primary.irq_waiting() != '0) begin
        if (irq_delay == 0) irq_delay = 1 + $urandom_range(20);
        else if (irq_delay > 1) irq_delay--;
        if (irq_delay == 1) next_in.irq = u_primary.irq_waiting();
      end else begin
        irq_delay = 0;
      end

      next_in.halt = $urandom_range(99) < halt_percent;

      // Restore of the snapshot into both cores
      if (restore_at != 0 && (commits >= restore_at || u_primary.frozen) && restore_step == 0
          && snapshot_taken) begin
        restore_running = 1'b1;
        if (restore_bad) snapshot[5] ^= 32'h1;
      end
      if (restore_running) begin
        next_in = '{halt: 1'b1, default: '0};
        if (restore_step < IMAGE_WORDS) begin
          restore_q.active <= 1'b1;
          restore_q.write  <= 1'b1;
          restore_q.index  <= IMAGE_IDX_W'(restore_step);
          restore_q.value  <= snapshot[restore_step];
          restore_step++;
        end else begin
          restore_q <= '0;
          restore_running = 1'b0;
          restore_step    = IMAGE_WORDS + 1;
          golden          = snapshot;
          commits         = snapshot_at;
          expected_beat   = 0;
          fetch_pending.delete();
          fetch_delay.delete();
          primary_beats.delete();
          primary_cycles.delete();
          data_busy = 1'b0;
          while (undo_addr.size() != 0) begin
            memory[undo_addr[$][31:2]] = undo_word[$];
            void'(undo_addr.pop_back());
            void'(undo_word.pop_back());
          end
        end
      end

      // Stagger line, refilled with halt entries around a restore
      pri_in_q     <= next_in;
      stagger_q[0] <= pri_in_q;
      for (int stage = 1; stage < DELAY; stage++) stagger_q[stage] <= stagger_q[stage-1];
      if (restore_running) begin
        foreach (stagger_q[stage]) stagger_q[stage] <= '{halt: 1'b1, default: '0};
      end
    end
  end

  // ==========================================================================
  // Corruption points taken from the trace
  // ==========================================================================
  function automatic bit record_writes(int unsigned position, logic [IMAGE_IDX_W-1:0] word);
    int unsigned first;
    first = u_primary.trace[position].write_first;
    for (
        int unsigned write = first; write < first + u_primary.trace[position].write_count; write++
    ) begin
      if (u_primary.write_index[write] == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Image words whose value reaches the record's commit beats
  function automatic logic [IMAGE_WORDS-1:0] read_words(int unsigned position);
    logic [IMAGE_WORDS-1:0] words;
    logic [           31:0] insn;
    logic [            4:0] rd;
    logic [            4:0] rs1;
    logic [            4:0] rs2;
    logic [            4:0] rs3;
    logic [            6:0] funct7;
    logic [IMAGE_IDX_W-1:0] result;
    bit                     csr_access;
    words  = '0;
    insn   = u_primary.trace[position].insn;
    rd     = insn[11:7];
    rs1    = insn[19:15];
    rs2    = insn[24:20];
    rs3    = insn[31:27];
    funct7 = insn[31:25];
    if (u_primary.trace[position].trap) return words;

    case (insn[6:0])
      OPCODE_STORE_FP: words[f_index(rs2)] = 1'b1;
      OPCODE_MADD, OPCODE_MSUB, OPCODE_NMSUB, OPCODE_NMADD: begin
        if (record_writes(position, f_index(rd))) begin
          words[f_index(rs1)] = 1'b1;
          words[f_index(rs2)] = 1'b1;
          words[f_index(rs3)] = 1'b1;
        end
      end
      OPCODE_OP_FP: begin
        result = funct7 inside {7'h50, 7'h60, 7'h70} ? x_index(rd) : f_index(rd);
        if (result != 0 && record_writes(position, result)) begin
          case (funct7)
            7'h68, 7'h78: ;
            7'h2C, 7'h60, 7'h70: words[f_index(rs1)] = 1'b1;
            default: begin
              words[f_index(rs1)] = 1'b1;
              words[f_index(rs2)] = 1'b1;
            end
          endcase
        end
      end
      OPCODE_SYSTEM: begin
        csr_access = insn[14:12] != 3'd0 && insn[14:12] != 3'd4;
        if (insn == MRET_WORD) begin
          words[IMG_MEPC] = 1'b1;
        end else if (csr_access && insn[31:20] == CSR_MEPC && rd != 0) begin
          words[IMG_MEPC] = record_writes(position, x_index(rd));
        end
      end
      default: ;
    endcase
    return words;
  endfunction

  // Spreads a seed over 32 bits, so that neighbouring seeds pick far apart
  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h7FEB_352D;
    value = value ^ (value >> 15);
    value = value * 32'h846C_A68B;
    return value ^ (value >> 16);
  endfunction

  // A read of an f register or of mepc, chosen by the seed, and a corruption
  // point between that word's last write and the read. A point before the
  // last write would be masked by the overwrite, so each word keeps the first
  // record from which a corruption survives.
  function automatic void pick_read_corruption(string kind);
    int unsigned                   survive_from  [IMAGE_WORDS];
    int unsigned                   read_at       [          $];
    int unsigned                   read_index    [          $];
    int unsigned                   first_at      [          $];
    logic        [IMAGE_WORDS-1:0] wanted;
    logic        [IMAGE_WORDS-1:0] words;
    int unsigned                   choice;
    int unsigned                   read_position;

    wanted = '0;
    if (kind == "mepc_read") begin
      wanted[IMG_MEPC] = 1'b1;
    end else begin
      for (int unsigned number = 0; number < 32; number++) wanted[f_index(5'(number))] = 1'b1;
    end
    foreach (survive_from[word]) survive_from[word] = 1;
    for (int unsigned position = 0; position < u_primary.trace_size; position++) begin
      words = read_words(position) & wanted;
      for (int unsigned word = 0; word < IMAGE_WORDS; word++) begin
        if (words[word]) begin
          read_at.push_back(position);
          read_index.push_back(word);
          first_at.push_back(survive_from[word]);
        end
      end
      for (
          int unsigned write = u_primary.trace[position].write_first;
          write < u_primary.trace[position].write_first + u_primary.trace[position].write_count;
          write++
      ) begin
        survive_from[u_primary.write_index[write]] = position + 1;
      end
    end
    if (read_at.size() == 0) $fatal(1, "%s holds no read of the word to corrupt", program_name);

    choice = mix(seed) % unsigned'(read_at.size());
    corrupt_index = read_index[choice];
    read_position = read_at[choice];
    corrupt_at = first_at[choice] +
        mix(seed ^ 32'h9E37_79B9) % (read_position - first_at[choice] + 1);
    $display("smoke %s: image word %0d corrupted at record %0d, read at record %0d of %0d reads",
             program_name, corrupt_index, corrupt_at, read_position, read_at.size());
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  // Scenario of each test name
  function automatic bit select_test(string name);
    program_name  = "pitch_main";
    halt_percent  = 10;
    snapshot_at   = 0;
    restore_at    = 0;
    corrupt_at    = 0;
    corrupt_index = 2;
    corrupt_kind  = "register";
    inject_fetch  = 0;
    inject_load   = 0;
    inject_stray  = 0;
    inject_error  = 0;
    restore_bad   = 1'b0;
    expect_model_errors = 1'b0;
    case (name)
      "main": ;
      "main_nohalt": halt_percent = 0;
      "store": begin
        program_name = "pitch_store";
        halt_percent = 25;
      end
      "irq": begin
        program_name = "pitch_irq";
        halt_percent = 5;
      end
      "main_restore": begin
        snapshot_at = 1500;
        restore_at  = 2600;
      end
      "irq_restore": begin
        program_name = "pitch_irq";
        snapshot_at  = 9000;
        restore_at   = 9400;
        halt_percent = 30;
      end
      "store_corrupt_sp": begin
        program_name = "pitch_store";
        corrupt_at   = 3000;
      end
      "irq_corrupt_sp": begin
        program_name = "pitch_irq";
        corrupt_at   = 5020;
      end
      "main_corrupt_freg": corrupt_kind = "f_read";
      "main_corrupt_mepc": corrupt_kind = "mepc_read";
      "main_corrupt_commit": begin
        corrupt_at   = 1000;
        corrupt_kind = "commit";
      end
      "store_corrupt_commit": begin
        program_name = "pitch_store";
        corrupt_at   = 1500;
        corrupt_kind = "commit";
      end
      "main_corrupt_load": begin
        corrupt_at   = 1582;
        corrupt_kind = "load";
      end
      "store_corrupt_restore": begin
        program_name = "pitch_store";
        corrupt_at   = 1600;
        snapshot_at  = 1500;
        restore_at   = 2500;
      end
      "main_fault_restore": begin
        inject_error = 30;
        snapshot_at  = 100;
        restore_at   = 100_000;
      end

      // Checks of the model itself, which must report an error
      "check_fetch": begin
        inject_fetch        = 500;
        expect_model_errors = 1'b1;
      end
      "check_load": begin
        inject_load         = 20;
        expect_model_errors = 1'b1;
      end
      "check_stray": begin
        inject_stray        = 3000;
        expect_model_errors = 1'b1;
      end
      "check_fault": begin
        inject_error        = 30;
        expect_model_errors = 1'b1;
      end
      "check_restore": begin
        snapshot_at         = 1500;
        restore_at          = 2600;
        restore_bad         = 1'b1;
        expect_model_errors = 1'b1;
      end
      "check_load_target": begin
        corrupt_at          = 1181;
        corrupt_kind        = "load";
        expect_model_errors = 1'b1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "main";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!select_test(test_name)) $fatal(1, "unknown test %s", test_name);

    foreach (golden[index]) golden[index] = '0;
    golden[IMG_PC]      = RESET_PC;
    golden[IMG_MISA]    = MISA_RESET;
    snapshot_taken      = 1'b0;
    commits             = 0;
    errors              = 0;
    expected_beat       = 0;
    beat_mismatches     = 0;
    lockstep_mismatches = 0;
    fetch_count         = 0;
    load_count          = 0;
    actuator_writes     = 0;

    load_image({"dv/tests/cases/pitch/", program_name, ".img"});
    u_primary.load_trace({"dv/tests/cases/pitch/", program_name, ".trace"});
    u_checker.load_trace({"dv/tests/cases/pitch/", program_name, ".trace"});
    u_primary.expect_access_fault = inject_error != 0 && !expect_model_errors;
    u_checker.expect_access_fault = inject_error != 0 && !expect_model_errors;
    u_primary.expect_errors       = expect_model_errors;
    u_checker.expect_errors       = expect_model_errors;
    if (corrupt_kind == "f_read" || corrupt_kind == "mepc_read") pick_read_corruption(corrupt_kind);
    if (corrupt_at != 0) begin
      case (corrupt_kind)
        "commit": u_primary.corrupt_commit(corrupt_at, 32'h0000_0100);
        "load":   u_primary.corrupt_load(corrupt_at, 32'h0000_0100);
        default:  u_primary.corrupt_register(corrupt_at, corrupt_index, 32'h0000_0100);
      endcase
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    while (!(u_primary.finished() && u_checker.finished()) && cycle < CYCLE_LIMIT) @(posedge clk);
    repeat (DELAY + 4) @(posedge clk);

    check(u_primary.finished() && u_checker.finished(), $sformatf(
          "cycle watchdog: %0d and %0d of %0d records after %0d cycles",
          u_primary.retired(),
          u_checker.retired(),
          u_primary.trace_length(),
          cycle
          ));
    check(read_word(32'h8000_FFFC) >> 16 == 32'h600D, $sformatf(
          "done word 0x%08h", read_word(32'h8000_FFFC)));
    if (inject_error != 0) begin
      check(beat_mismatches == 4, $sformatf(
            "%0d beats differ from the trace, not the four of the trap entry", beat_mismatches));
    end else if (corrupt_at == 0) begin
      check(beat_mismatches == 0, $sformatf("%0d beats differ from the trace", beat_mismatches));
      check(lockstep_mismatches == 0, $sformatf(
            "%0d checker beats differ from the primary", lockstep_mismatches));
    end else begin
      check(lockstep_mismatches != 0, "the corrupted register never reached a commit");
    end
    if (restore_at == 0) begin
      foreach (sensor_reads[addr]) begin
        check(sensor_reads[addr] == 1, $sformatf(
              "sensor 0x%08h read %0d times", addr, sensor_reads[addr]));
      end
    end
    $display("smoke %s: %0d records, %0d commits, %0d cycles, %0d restores, %0d actuator writes",
             program_name, u_primary.trace_length(), u_primary.total_commits, cycle,
             u_primary.restore_count, actuator_writes);
    $display("smoke %s: %0d beats off the trace, %0d checker beats off the primary", program_name,
             beat_mismatches, lockstep_mismatches);
    if (expect_model_errors) begin
      if (u_primary.error_count != 0) $display("TEST PASSED: %s", test_name);
      else $display("TEST FAILED: %s (the model reported nothing)", test_name);
    end else if (errors == 0 && u_primary.error_count == 0 && u_checker.error_count == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $display("TEST FAILED: %s (%0d bench errors, %0d primary and %0d checker model errors)",
               test_name, errors, u_primary.error_count, u_checker.error_count);
    end
    $finish;
  end

endmodule
