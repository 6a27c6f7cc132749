// ============================================================================
// bya_core_model_pkg.sv : trace files, decode and restore search of core models
// ============================================================================

package bya_core_model_pkg;
  import bya_tb_pkg::*;

  // ==========================================================================
  // Shared state
  // ==========================================================================
  // Set by the first injected fault of any model and cleared by a restore.
  // While set, a load whose data differs from the trace is followed as a
  // corrupted value instead of being reported, because the primary's faulty
  // stores reach both cores through memory.
  bit fault_window = 1'b0;

  // ==========================================================================
  // Encodings and records
  // ==========================================================================
  localparam logic [6:0] OPCODE_LOAD = 7'h03;
  localparam logic [6:0] OPCODE_LOAD_FP = 7'h07;
  localparam logic [6:0] OPCODE_OP_IMM = 7'h13;
  localparam logic [6:0] OPCODE_AUIPC = 7'h17;
  localparam logic [6:0] OPCODE_STORE = 7'h23;
  localparam logic [6:0] OPCODE_STORE_FP = 7'h27;
  localparam logic [6:0] OPCODE_OP = 7'h33;
  localparam logic [6:0] OPCODE_LUI = 7'h37;
  localparam logic [6:0] OPCODE_MADD = 7'h43;
  localparam logic [6:0] OPCODE_MSUB = 7'h47;
  localparam logic [6:0] OPCODE_NMSUB = 7'h4B;
  localparam logic [6:0] OPCODE_NMADD = 7'h4F;
  localparam logic [6:0] OPCODE_OP_FP = 7'h53;
  localparam logic [6:0] OPCODE_BRANCH = 7'h63;
  localparam logic [6:0] OPCODE_JALR = 7'h67;
  localparam logic [6:0] OPCODE_JAL = 7'h6F;
  localparam logic [6:0] OPCODE_SYSTEM = 7'h73;

  localparam logic [31:0] MRET_WORD = 32'h3020_0073;

  localparam logic [31:0] MCAUSE_FETCH_FAULT = 32'd1;
  localparam logic [31:0] MCAUSE_LOAD_FAULT = 32'd5;
  localparam logic [31:0] MCAUSE_STORE_FAULT = 32'd7;

  typedef enum logic [2:0] {
    KIND_PLAIN,
    KIND_LOAD,
    KIND_STORE,
    KIND_JALR,
    KIND_CSR,
    KIND_MRET,
    KIND_TRAP
  } kind_e;

  // One trace record with its decoded operands
  typedef struct packed {
    logic [XLEN-1:0]        pc;
    logic [XLEN-1:0]        insn;
    logic [XLEN-1:0]        next_pc;
    logic                   trap;
    logic                   interrupt;
    logic                   wfi;
    logic [IRQ_W-1:0]       irq_line;
    logic [31:0]            write_first;
    logic [31:0]            write_count;
    logic                   mem_valid;
    logic                   mem_write;
    logic [SIZE_W-1:0]      mem_size;
    logic [ADDR_W-1:0]      mem_addr;
    logic [DATA_W-1:0]      mem_data;
    logic [STRB_W-1:0]      mem_strb;
    kind_e                  kind;
    logic [IMAGE_IDX_W-1:0] dest;
    logic [IMAGE_IDX_W-1:0] source_a;
    logic [IMAGE_IDX_W-1:0] source_b;
    logic [IMAGE_IDX_W-1:0] source_c;
    logic [IMAGE_IDX_W-1:0] csr;
  } record_t;

  // ==========================================================================
  // Decode and data helpers
  // ==========================================================================
  function automatic record_t decode(record_t record);
    logic [6:0] opcode;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [4:0] rs3;
    logic [2:0] funct3;
    logic [6:0] funct7;
    opcode          = record.insn[6:0];
    rd              = record.insn[11:7];
    funct3          = record.insn[14:12];
    rs1             = record.insn[19:15];
    rs2             = record.insn[24:20];
    rs3             = record.insn[31:27];
    funct7          = record.insn[31:25];
    record.kind     = KIND_PLAIN;
    record.dest     = '0;
    record.source_a = '0;
    record.source_b = '0;
    record.source_c = '0;
    record.csr      = '0;
    if (record.trap) begin
      record.kind = KIND_TRAP;
      return record;
    end
    case (opcode)
      OPCODE_LUI, OPCODE_AUIPC, OPCODE_JAL: record.dest = x_index(rd);
      OPCODE_OP_IMM: begin
        record.dest     = x_index(rd);
        record.source_a = x_index(rs1);
      end
      OPCODE_OP: begin
        record.dest     = x_index(rd);
        record.source_a = x_index(rs1);
        record.source_b = x_index(rs2);
      end
      OPCODE_JALR: begin
        record.kind     = KIND_JALR;
        record.dest     = x_index(rd);
        record.source_a = x_index(rs1);
      end
      OPCODE_BRANCH: begin
        record.source_a = x_index(rs1);
        record.source_b = x_index(rs2);
      end
      OPCODE_LOAD, OPCODE_LOAD_FP: begin
        record.kind     = KIND_LOAD;
        record.dest     = opcode == OPCODE_LOAD ? x_index(rd) : f_index(rd);
        record.source_a = x_index(rs1);
      end
      OPCODE_STORE, OPCODE_STORE_FP: begin
        record.kind     = KIND_STORE;
        record.source_a = x_index(rs1);
        record.source_b = opcode == OPCODE_STORE ? x_index(rs2) : f_index(rs2);
      end
      OPCODE_MADD, OPCODE_MSUB, OPCODE_NMSUB, OPCODE_NMADD: begin
        record.dest     = f_index(rd);
        record.source_a = f_index(rs1);
        record.source_b = f_index(rs2);
        record.source_c = f_index(rs3);
      end
      OPCODE_OP_FP: begin
        case (funct7)
          7'h68, 7'h78: begin
            record.dest     = f_index(rd);
            record.source_a = x_index(rs1);
          end
          7'h60, 7'h70: begin
            record.dest     = x_index(rd);
            record.source_a = f_index(rs1);
          end
          7'h50: begin
            record.dest     = x_index(rd);
            record.source_a = f_index(rs1);
            record.source_b = f_index(rs2);
          end
          7'h2C: begin
            record.dest     = f_index(rd);
            record.source_a = f_index(rs1);
          end
          default: begin
            record.dest     = f_index(rd);
            record.source_a = f_index(rs1);
            record.source_b = f_index(rs2);
          end
        endcase
      end
      OPCODE_SYSTEM: begin
        if (record.insn == MRET_WORD) begin
          record.kind = KIND_MRET;
        end else if (funct3 != 3'd0 && funct3 != 3'd4) begin
          record.kind     = KIND_CSR;
          record.dest     = x_index(rd);
          record.source_a = funct3[2] ? '0 : x_index(rs1);
          record.csr      = csr_image_index(record.insn[31:20]);
        end
      end
      default:                              ;
    endcase
    return record;
  endfunction

  function automatic logic [IMAGE_IDX_W-1:0] x_index(logic [4:0] register);
    return IMAGE_IDX_W'(register);
  endfunction

  function automatic logic [IMAGE_IDX_W-1:0] f_index(logic [4:0] register);
    return IMG_F_BASE + IMAGE_IDX_W'(register);
  endfunction

  function automatic logic [IMAGE_IDX_W-1:0] csr_image_index(logic [11:0] number);
    case (number)
      12'h001, 12'h002, 12'h003: return IMG_FCSR;
      12'h300: return IMG_MSTATUS;
      12'h310: return IMG_MSTATUSH;
      12'h301: return IMG_MISA;
      12'h304: return IMG_MIE;
      12'h305: return IMG_MTVEC;
      12'h306: return IMG_MCOUNTEN;
      12'h320: return IMG_MCOUNTINH;
      12'h340: return IMG_MSCRATCH;
      12'h341: return IMG_MEPC;
      12'h342: return IMG_MCAUSE;
      12'h343: return IMG_MTVAL;
      12'h344: return IMG_MIP;
      12'h30A: return IMG_MENVCFG;
      12'h31A: return IMG_MENVCFGH;
      12'h747: return IMG_MSECCFG;
      12'h757: return IMG_MSECCFGH;
      12'h34A: return IMG_MTINST;
      12'h34B: return IMG_MTVAL2;
      12'hF15: return IMG_MCONFIGPTR;
      default: return '0;
    endcase
  endfunction

  function automatic logic [IRQ_W-1:0] cause_line(logic [31:0] cause);
    case (cause)
      32'h8000_0003: return 3'b001;
      32'h8000_0007: return 3'b010;
      32'h8000_000B: return 3'b100;
      default:       return 3'b000;
    endcase
  endfunction

  function automatic void reset_image(ref logic [XLEN-1:0] words[IMAGE_WORDS]);
    foreach (words[index]) words[index] = '0;
    words[IMG_PC]   = RESET_PC;
    words[IMG_MISA] = MISA_RESET;
  endfunction

  function automatic logic [XLEN-1:0] size_mask(logic [SIZE_W-1:0] size);
    case (size)
      2'd0:    return 32'h0000_00FF;
      2'd1:    return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [STRB_W-1:0] lane_strobe(logic [ADDR_W-1:0] addr,
                                                    logic [SIZE_W-1:0] size);
    case (size)
      2'd0:    return STRB_W'(4'b0001 << addr[1:0]);
      2'd1:    return STRB_W'(4'b0011 << addr[1:0]);
      default: return 4'b1111;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] strobe_bits(logic [STRB_W-1:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // A corrupted address keeps its natural alignment
  function automatic logic [ADDR_W-1:0] align(logic [ADDR_W-1:0] addr, logic [SIZE_W-1:0] size);
    case (size)
      2'd0:    return addr;
      2'd1:    return {addr[31:1], 1'b0};
      default: return {addr[31:2], 2'b00};
    endcase
  endfunction

  function automatic logic [XLEN-1:0] load_value(logic [XLEN-1:0] insn, logic [ADDR_W-1:0] addr,
                                                 logic [DATA_W-1:0] word);
    logic [DATA_W-1:0] shifted;
    shifted = word >> (8 * addr[1:0]);
    if (insn[6:0] == OPCODE_LOAD_FP) return shifted;
    case (insn[14:12])
      3'd0:    return {{24{shifted[7]}}, shifted[7:0]};
      3'd1:    return {{16{shifted[15]}}, shifted[15:0]};
      3'd4:    return {24'd0, shifted[7:0]};
      3'd5:    return {16'd0, shifted[15:0]};
      default: return shifted;
    endcase
  endfunction

  // ==========================================================================
  // Trace files
  // ==========================================================================
  // Reads a trace file, with the old value of every image write for rewinding
  function automatic void read_trace(
      string path, ref record_t trace[$], ref logic [IMAGE_IDX_W-1:0] write_index[$],
      ref logic [XLEN-1:0] write_value[$], ref logic [XLEN-1:0] write_old[$]);
    int                 fd;
    int                 line_number;
    int                 fields;
    int                 end_count;
    string              line;
    record_t            record;
    bit                 open_record;
    logic    [XLEN-1:0] walk        [IMAGE_WORDS];
    logic    [    31:0] a;
    logic    [    31:0] b;
    logic    [    31:0] c;
    logic    [    31:0] d;
    logic    [    31:0] e;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%m: cannot open trace %s", path);
    trace.delete();
    write_index.delete();
    write_value.delete();
    write_old.delete();
    reset_image(walk);
    line_number = 0;
    end_count   = -1;
    open_record = 1'b0;
    record      = '0;

    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if (end_count >= 0) $fatal(1, "%m: %s:%0d: text after the end line", path, line_number);
      case (line[0])
        "i": begin
          if (open_record) append_record(trace, record);
          fields = $sscanf(line, "i %h %h %h %h", a, b, c, d);
          if (fields != 4) $fatal(1, "%m: %s:%0d: bad instruction line", path, line_number);
          record             = '0;
          record.pc          = a;
          record.insn        = b;
          record.next_pc     = c;
          record.trap        = d[0];
          record.interrupt   = d[1];
          record.wfi         = d[2];
          record.write_first = write_index.size();
          open_record        = 1'b1;
        end
        "w": begin
          fields = $sscanf(line, "w %d %h", a, b);
          if (fields != 2 || !open_record || a == 0 || a >= IMAGE_WORDS) begin
            $fatal(1, "%m: %s:%0d: bad write line", path, line_number);
          end
          write_index.push_back(IMAGE_IDX_W'(a));
          write_value.push_back(b);
          write_old.push_back(walk[a]);
          walk[a] = b;
          record.write_count++;
          if (record.trap && a == 32'(IMG_MCAUSE)) record.irq_line = cause_line(b);
        end
        "m": begin
          fields = $sscanf(line, "m %d %d %h %h %h", a, b, c, d, e);
          if (fields != 5 || !open_record || b > 2) begin
            $fatal(1, "%m: %s:%0d: bad memory line", path, line_number);
          end
          record.mem_valid = 1'b1;
          record.mem_write = a[0];
          record.mem_size  = SIZE_W'(b);
          record.mem_addr  = c;
          record.mem_data  = d;
          record.mem_strb  = STRB_W'(e);
        end
        "e": begin
          if (open_record) append_record(trace, record);
          open_record = 1'b0;
          fields      = $sscanf(line, "e %d", a);
          if (fields != 1) $fatal(1, "%m: %s:%0d: bad end line", path, line_number);
          end_count = a;
        end
        default: $fatal(1, "%m: %s:%0d: unparsed line", path, line_number);
      endcase
    end
    $fclose(fd);

    if (end_count < 0) $fatal(1, "%m: %s has no end line", path);
    if (end_count != trace.size()) begin
      $fatal(1, "%m: %s holds %0d records, end line says %0d", path, trace.size(), end_count);
    end
  endfunction

  function automatic void append_record(ref record_t trace[$], input record_t record);
    if (record.trap && record.irq_line == '0) begin
      $fatal(1, "%m: trap record at 0x%08h without an interrupt cause", record.pc);
    end
    if (trace.size() != 0 && trace[trace.size()-1].next_pc != record.pc) begin
      $fatal(1, "%m: record at 0x%08h does not follow 0x%08h", record.pc,
             trace[trace.size()-1].next_pc);
    end
    trace.push_back(decode(record));
  endfunction

  // ==========================================================================
  // Restore matching
  // ==========================================================================
  // PC of a trace position, the last record's next PC past the end
  function automatic logic [XLEN-1:0] trace_pc(ref record_t trace[$], input int unsigned index);
    if (index < trace.size()) return trace[index].pc;
    return trace.size() == 0 ? RESET_PC : trace[trace.size()-1].next_pc;
  endfunction

  // Trace position whose architectural state equals the restored image,
  // searched backward from the current position and then forward, or -1
  function automatic int find_position(
      ref record_t trace[$], ref logic [IMAGE_IDX_W-1:0] write_index[$],
      ref logic [XLEN-1:0] write_value[$], ref logic [XLEN-1:0] write_old[$],
      input logic [XLEN-1:0] image[IMAGE_WORDS], input logic [XLEN-1:0] restore_image[IMAGE_WORDS],
      input int unsigned position, output logic [XLEN-1:0] work[IMAGE_WORDS]);
    int unsigned                   mismatches;
    int unsigned                   index;
    int                            write;
    bit                            found;
    logic        [IMAGE_IDX_W-1:0] word;

    found = 1'b0;
    work = image;
    mismatches = 0;
    for (int unsigned word_index = 1; word_index < IMAGE_WORDS; word_index++) begin
      if (work[word_index] !== restore_image[word_index]) mismatches++;
    end
    index = position;
    forever begin
      if (mismatches == 0 && trace_pc(trace, index) === restore_image[IMG_PC]) begin
        found = 1'b1;
        break;
      end
      if (index == 0) break;
      index--;
      for (
          write = int'(trace[index].write_first + trace[index].write_count) - 1;
          write >= int'(trace[index].write_first);
          write--
      ) begin
        word = write_index[write];
        if (work[word] !== restore_image[word]) mismatches--;
        work[word] = write_old[write];
        if (work[word] !== restore_image[word]) mismatches++;
      end
    end

    if (!found) begin
      work       = image;
      mismatches = 0;
      for (int unsigned word_index = 1; word_index < IMAGE_WORDS; word_index++) begin
        if (work[word_index] !== restore_image[word_index]) mismatches++;
      end
      index = position;
      while (index < trace.size()) begin
        for (
            write = int'(trace[index].write_first);
            write < int'(trace[index].write_first + trace[index].write_count);
            write++
        ) begin
          word = write_index[write];
          if (work[word] !== restore_image[word]) mismatches--;
          work[word] = write_value[write];
          if (work[word] !== restore_image[word]) mismatches++;
        end
        index++;
        if (mismatches == 0 && trace_pc(trace, index) === restore_image[IMG_PC]) begin
          found = 1'b1;
          break;
        end
      end
    end

    return found ? int'(index) : -1;
  endfunction

endpackage
