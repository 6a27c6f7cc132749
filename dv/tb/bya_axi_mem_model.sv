// ============================================================================
// bya_axi_mem_model.sv : AXI4 memory with sensor and actuator devices
// ============================================================================

module bya_axi_mem_model
  import bya_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] cycle_i,

    input  logic              awvalid_i,
    output logic              awready_o,
    input  logic [ADDR_W-1:0] awaddr_i,
    input  logic              wvalid_i,
    output logic              wready_o,
    input  logic [DATA_W-1:0] wdata_i,
    input  logic [STRB_W-1:0] wstrb_i,
    output logic              bvalid_o,
    input  logic              bready_i,
    output logic [       1:0] bresp_o,

    input  logic              arvalid_i,
    output logic              arready_o,
    input  logic [ADDR_W-1:0] araddr_i,
    input  logic [       2:0] arprot_i,
    input  logic [       2:0] arsize_i,
    output logic              rvalid_o,
    input  logic              rready_i,
    output logic [DATA_W-1:0] rdata_o,
    output logic [       1:0] rresp_o,
    output logic              rlast_o
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  int unsigned        read_latency_min = 1;
  int unsigned        read_latency_max = 4;
  int unsigned        write_latency_min = 1;
  int unsigned        write_latency_max = 4;
  int unsigned        ready_percent = 100;
  int unsigned        valid_percent = 100;

  logic        [31:0] device_base = DEV_BASE_RESET;
  logic        [31:0] device_mask = DEV_MASK_RESET;
  logic        [31:0] actuator_base = ACT_BASE_RESET;
  logic        [31:0] actuator_mask = ACT_MASK_RESET;
  int unsigned        device_latency = 0;

  bit                 read_error_at                  [logic [31:0]];
  bit                 write_error_at                 [logic [31:0]];
  logic        [31:0] sensor_values                  [logic [31:0]] [$];
  bit                 sensor_single                  [logic [31:0]];
  int unsigned        sensor_reads                   [logic [31:0]];
  logic        [31:0] ordered_after                  [logic [31:0]];

  // ==========================================================================
  // Device registers by kind
  // ==========================================================================
  // Device-class addresses have a side effect on read unless a range below
  // declares them latched. FIFO windows pop on a read of any of their words.
  logic        [31:0] latched_base                   [$];
  logic        [31:0] latched_mask                   [$];
  int unsigned        fifo_bytes                     [logic [31:0]];
  logic        [31:0] fifo_values                    [logic [31:0]] [$];
  logic        [31:0] clear_value                    [logic [31:0]];
  logic        [31:0] select_addr = '1;
  logic        [31:0] result_addr = '1;
  logic        [31:0] select_value;
  int unsigned        select_writes;

  int                 error_count;

  // ==========================================================================
  // Storage and records
  // ==========================================================================
  typedef struct {
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [63:0] cycle;
  } write_record_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
    logic [63:0] due;
  } response_t;

  logic          [31:0] memory            [logic [29:0]];
  write_record_t        device_writes     [$];
  int unsigned          device_write_count[logic [31:0]];
  int unsigned          total_reads;
  int unsigned          total_writes;
  int unsigned          fetch_reads;

  logic          [31:0] pending_aw        [$];
  write_record_t        pending_w         [$];
  response_t            read_queue        [$];
  response_t            write_queue       [$];

  // ==========================================================================
  // Test interface
  // ==========================================================================
  function automatic bit in_device(logic [31:0] addr);
    return (addr & device_mask) == device_base;
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    if (memory.exists(addr[31:2])) return memory[addr[31:2]];
    return 32'h0;
  endfunction

  function automatic void write_word(logic [31:0] addr, logic [31:0] data);
    memory[addr[31:2]] = data;
  endfunction

  function automatic void preload_sensor(logic [31:0] addr, logic [31:0] value,
                                         bit single_shot = 1'b1);
    sensor_values[addr].push_back(value);
    sensor_single[addr] = single_shot;
  endfunction

  // Side-effect-free register holding one value
  function automatic void preload_latched(logic [31:0] addr, logic [31:0] value);
    add_latched({addr[31:2], 2'b00}, 32'hFFFF_FFFC);
    memory[addr[31:2]] = value;
  endfunction

  function automatic void expect_write_before_read(logic [31:0] write_addr, logic [31:0] read_addr);
    ordered_after[read_addr] = write_addr;
  endfunction

  function automatic void add_latched(logic [31:0] base, logic [31:0] mask);
    latched_base.push_back(base);
    latched_mask.push_back(mask);
  endfunction

  // The words of the window already in memory become the first entries
  function automatic void add_fifo(logic [31:0] base, int unsigned bytes);
    fifo_bytes[base] = bytes;
    for (int unsigned offset = 0; offset < bytes; offset += 4) begin
      if (memory.exists((base + offset) >> 2)) begin
        fifo_values[base].push_back(memory[(base+offset)>>2]);
      end
    end
  endfunction

  function automatic void push_fifo(logic [31:0] base, logic [31:0] value);
    fifo_values[base].push_back(value);
  endfunction

  function automatic void add_clear_on_read(logic [31:0] addr, logic [31:0] value);
    clear_value[{addr[31:2], 2'b00}] = value;
  endfunction

  // Channel select register and the result register that reads the channel
  function automatic void add_channel_select(logic [31:0] select, logic [31:0] result,
                                             logic [31:0] initial_channel);
    select_addr  = select;
    result_addr  = result;
    select_value = initial_channel;
  endfunction

  function automatic logic [31:0] channel_value(logic [31:0] channel);
    return 32'hADC0_0000 | {16'd0, channel[7:0], 8'h5A};
  endfunction

  function automatic bit latched(logic [31:0] addr);
    foreach (latched_base[i]) if ((addr & latched_mask[i]) == latched_base[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit device_class(logic [31:0] addr);
    return in_device(addr) || in_region(addr, actuator_base, actuator_mask);
  endfunction

  function automatic bit side_effecting(logic [31:0] addr);
    return device_class(addr) && !latched(addr);
  endfunction

  function automatic bit fifo_window(logic [31:0] addr, output logic [31:0] base);
    foreach (fifo_bytes[window]) begin
      if (addr >= window && addr - window < fifo_bytes[window]) begin
        base = window;
        return 1'b1;
      end
    end
    base = '0;
    return 1'b0;
  endfunction

  function automatic int unsigned fifo_left(logic [31:0] base);
    return fifo_values.exists(base) ? fifo_values[base].size() : 0;
  endfunction

  // Hex image: "@word_address" lines set the position, other lines hold one word each
  function automatic int load_hex(string path, logic [31:0] byte_base);
    int           fd;
    int           count;
    string        line;
    logic  [31:0] value;
    logic  [31:0] addr;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: %m: cannot open %s", path);
      error_count++;
      return -1;
    end
    addr  = byte_base;
    count = 0;
    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() == 0 || line[0] == "/" || line[0] == "#" || line[0] == "\n") continue;
      if (line[0] == "@") begin
        if ($sscanf(line.substr(1, line.len() - 1), "%h", value) == 1) addr = value << 2;
        continue;
      end
      if ($sscanf(line, "%h", value) == 1) begin
        memory[addr[31:2]] = value;
        addr += 4;
        count++;
      end
    end
    $fclose(fd);
    return count;
  endfunction

  // A device word of the program image may be read once. A preloaded sensor
  // queue gives one value per read, and other device words return a pattern.
  function automatic logic [31:0] sensor_read(logic [31:0] addr);
    logic [31:0] value;
    logic [31:0] base;
    sensor_reads[addr] = sensor_reads.exists(addr) ? sensor_reads[addr] + 1 : 1;
    if (fifo_window(addr, base)) begin
      if (fifo_left(base) == 0) begin
        $display("ERROR: %m: pop of the empty FIFO at 0x%08x at cycle %0d", addr, cycle_i);
        error_count++;
        return 32'hDEAD_F1F0;
      end
      return fifo_values[base].pop_front();
    end
    if (clear_value.exists({addr[31:2], 2'b00})) begin
      value = clear_value[{addr[31:2], 2'b00}];
      clear_value[{addr[31:2], 2'b00}] = '0;
      return value;
    end
    if ({addr[31:2], 2'b00} == result_addr) return channel_value(select_value);
    if (latched(addr) && !sensor_values.exists(addr)) begin
      if (memory.exists(addr[31:2])) return memory[addr[31:2]];
      return {addr[15:0], 16'h1A7C};
    end
    if (sensor_values.exists(addr) && sensor_values[addr].size() != 0) begin
      value = sensor_values[addr].pop_front();
      if (!sensor_single[addr]) sensor_values[addr].push_back(value + 32'd1);
      return value;
    end
    if ((sensor_single.exists(
            addr
        ) && sensor_single[addr]) || (memory.exists(
            addr[31:2]
        ) && sensor_reads[addr] > 1)) begin
      $display("ERROR: %m: second read of sensor 0x%08x at cycle %0d", addr, cycle_i);
      error_count++;
      return 32'hDEAD_0000 | 32'(sensor_reads[addr]);
    end
    if (memory.exists(addr[31:2])) return memory[addr[31:2]];
    return {addr[15:0], 16'(sensor_reads[addr])};
  endfunction

  // ==========================================================================
  // Channel behaviour
  // ==========================================================================
  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  // A draw is taken as a statement of its own, never as an operand of && or
  // ?:. Verilator evaluated such an operand every cycle in the test build and
  // only behind a true left side in the coverage build, so the shared random
  // sequence, and every later latency and ready, differed between the two.
  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned latency;
    logic showing;
    logic response_chance;
    write_record_t record;
    if (!rst_ni) begin
      pending_aw.delete();
      pending_w.delete();
      read_queue.delete();
      write_queue.delete();
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      bresp_o   <= RESP_OKAY;
      rvalid_o  <= 1'b0;
      rdata_o   <= '0;
      rresp_o   <= RESP_OKAY;
      rlast_o   <= 1'b0;
    end else begin
      // Read address
      if (arvalid_i && arready_o) begin
        total_reads++;
        latency = pick(read_latency_min, read_latency_max);
        resp    = read_error_at.exists({araddr_i[31:2], 2'b00}) ? RESP_SLVERR : RESP_OKAY;
        if (arprot_i[2]) fetch_reads++;
        if (in_device(araddr_i)) begin
          latency += device_latency;
          if (ordered_after.exists(
                  araddr_i
              ) && !device_write_count.exists(
                  ordered_after[araddr_i]
              )) begin
            $display("ERROR: %m: device read of 0x%08x before the write to 0x%08x (cycle %0d)",
                     araddr_i, ordered_after[araddr_i], cycle_i);
            error_count++;
          end
          data = sensor_read(araddr_i);
        end else begin
          data = read_word(araddr_i);
        end
        read_queue.push_back('{data, resp, cycle_i + 64'(latency)});
      end

      // Write address and data
      if (awvalid_i && awready_o) pending_aw.push_back(awaddr_i);
      if (wvalid_i && wready_o) pending_w.push_back('{'0, wdata_i, wstrb_i, cycle_i});
      while (pending_aw.size() != 0 && pending_w.size() != 0) begin
        record      = pending_w.pop_front();
        record.addr = pending_aw.pop_front();
        total_writes++;
        resp = write_error_at.exists({record.addr[31:2], 2'b00}) ? RESP_SLVERR : RESP_OKAY;
        latency = pick(write_latency_min, write_latency_max);
        if ({record.addr[31:2], 2'b00} == select_addr && resp == RESP_OKAY) begin
          select_value = record.data;
          select_writes++;
        end
        if (in_device(record.addr) || in_region(record.addr, actuator_base, actuator_mask)) begin
          record.cycle = cycle_i;
          device_writes.push_back(record);
          device_write_count[record.addr] = device_write_count.exists(record.addr) ?
              device_write_count[record.addr] + 1 : 1;
          latency += device_latency;
        end
        if (resp == RESP_OKAY) begin
          data = read_word(record.addr);
          for (int i = 0; i < 4; i++) if (record.strb[i]) data[8*i+:8] = record.data[8*i+:8];
          write_word(record.addr, data);
        end
        write_queue.push_back('{'0, resp, cycle_i + 64'(latency)});
      end

      // Read data
      showing = rvalid_o;
      if (rvalid_o && rready_i) begin
        void'(read_queue.pop_front());
        showing = 1'b0;
      end
      if (!showing) begin
        response_chance = chance(valid_percent);
        if (read_queue.size() != 0 && read_queue[0].due <= cycle_i && response_chance) begin
          rvalid_o <= 1'b1;
          rdata_o  <= read_queue[0].data;
          rresp_o  <= read_queue[0].resp;
          rlast_o  <= 1'b1;
        end else begin
          rvalid_o <= 1'b0;
        end
      end

      // Write response
      showing = bvalid_o;
      if (bvalid_o && bready_i) begin
        void'(write_queue.pop_front());
        showing = 1'b0;
      end
      if (!showing) begin
        response_chance = chance(valid_percent);
        if (write_queue.size() != 0 && write_queue[0].due <= cycle_i && response_chance) begin
          bvalid_o <= 1'b1;
          bresp_o  <= write_queue[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      // Ready back-pressure
      awready_o <= chance(ready_percent);
      wready_o  <= chance(ready_percent);
      arready_o <= chance(ready_percent);
    end
  end

endmodule
