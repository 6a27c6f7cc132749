// ============================================================================
// bya_foc_cordic_tb.sv : unit testbench of the pipelined CORDIC
// ============================================================================

module bya_foc_cordic_tb;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int LATENCY = 19;
  localparam int IN_W = 18;
  localparam int ANGLE_W = 16;
  localparam int TAG_W = 16;
  localparam int ITERATIONS = 16;
  localparam int INV_GAIN = 39797;
  localparam int GAIN_SHIFT = 18;
  localparam int Z_W = 20;
  localparam real PI = 3.14159265358979323846;

  // Full scale of a Clarke vector, of two saturated PI outputs, and of one axis
  localparam int CLARKE_SCALE = 58000;
  localparam int PI_SCALE = 46341;
  localparam int AXIS_SCALE = 32768;

  // Tolerances against double precision: the rotation leaves one LSB of the
  // Park budget to the Clarke transform
  localparam real ROTATION_TOL = 5.0;
  localparam real MAGNITUDE_TOL = 3.0;
  // Truncation in the iterations leaves up to 13 LSB of angle error just
  // above the magnitude floor, which test phase_edge probes
  localparam real PHASE_TOL = 16.0;
  localparam real PHASE_MIN_MAGNITUDE = 1024.0;

  localparam int RANDOM_VECTORS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef struct {
    longint cycle;
    int     tag;
    int     x;
    int     y;
    int     angle;
  } item_t;

  // ==========================================================================
  // Devices under test
  // ==========================================================================
  logic                      clk = 1'b0;
  logic                      rst_n;
  logic                      in_valid;
  logic        [  TAG_W-1:0] in_tag;
  logic signed [   IN_W-1:0] in_x;
  logic signed [   IN_W-1:0] in_y;
  logic        [ANGLE_W-1:0] in_angle;

  logic                      rot_valid;
  logic        [  TAG_W-1:0] rot_tag;
  logic signed [   IN_W-1:0] rot_x;
  logic signed [   IN_W-1:0] rot_y;
  logic        [ANGLE_W-1:0] rot_angle;

  logic                      vec_valid;
  logic        [  TAG_W-1:0] vec_tag;
  logic signed [   IN_W-1:0] vec_x;
  logic signed [   IN_W-1:0] vec_y;
  logic        [ANGLE_W-1:0] vec_angle;

  bya_foc_cordic #(
      .VECTORING(1'b0),
      .TAG_W    (TAG_W)
  ) u_rotation (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_tag_i   (in_tag),
      .in_x_i     (in_x),
      .in_y_i     (in_y),
      .in_angle_i (in_angle),
      .out_valid_o(rot_valid),
      .out_tag_o  (rot_tag),
      .out_x_o    (rot_x),
      .out_y_o    (rot_y),
      .out_angle_o(rot_angle)
  );

  bya_foc_cordic #(
      .VECTORING(1'b1),
      .TAG_W    (TAG_W)
  ) u_vectoring (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_tag_i   (in_tag),
      .in_x_i     (in_x),
      .in_y_i     (in_y),
      .in_angle_i (in_angle),
      .out_valid_o(vec_valid),
      .out_tag_o  (vec_tag),
      .out_x_o    (vec_x),
      .out_y_o    (vec_y),
      .out_angle_o(vec_angle)
  );

  always #1 clk = ~clk;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // A generator of its own gives both simulators the same vectors for a seed
  longint unsigned rand_state;

  function automatic int unsigned next_rand();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 7;
    rand_state ^= rand_state << 17;
    return int'(rand_state >> 32);
  endfunction

  function automatic int rand_range(int low, int high);
    int unsigned span;
    span = high - low + 1;
    return low + int'(next_rand() % span);
  endfunction

  // ==========================================================================
  // Reference iteration
  // ==========================================================================
  int atan_table[ITERATIONS];

  function automatic longint floor_shift(longint value, int shift);
    longint divisor;
    divisor = longint'(1) << shift;
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic longint wrap(longint value, int width);
    longint span;
    span  = longint'(1) << width;
    value = value % span;
    if (value < 0) value += span;
    return value;
  endfunction

  // Returns 0 when an intermediate value leaves the 20-bit range
  function automatic bit model(input bit vectoring, input int x_in, input int y_in, input int angle,
                               output int x_out, output int y_out, output int phase_out);
    longint x;
    longint y;
    longint z;
    longint x_next;
    longint y_next;
    longint limit;
    int     turn;
    int     quadrant;
    longint residue;
    bit     in_range;

    limit = longint'(1) << (Z_W - 1);
    x = longint'(x_in) * 4;
    y = longint'(y_in) * 4;
    in_range = 1'b1;

    if (vectoring) begin
      z = 0;
      if (x < 0) begin
        x = -x;
        y = -y;
        z = limit;
      end
    end else begin
      quadrant = int'(wrap(angle + 8192, 16) / 16384);
      residue  = wrap(angle - quadrant * 16384, 16);
      if (residue >= 32768) residue -= 65536;
      z = residue * 16;
      repeat (quadrant) begin
        x_next = -y;
        y = x;
        x = x_next;
      end
    end

    for (int i = 0; i < ITERATIONS; i++) begin
      if (vectoring) turn = (y < 0) ? 1 : -1;
      else turn = (z >= 0) ? 1 : -1;
      x_next = x - turn * floor_shift(y, i);
      y_next = y + turn * floor_shift(x, i);
      z = z - turn * atan_table[i];
      x = x_next;
      y = y_next;
      if (x >= limit || x < -limit || y >= limit || y < -limit) in_range = 1'b0;
    end

    x_out = int'(floor_shift(x * INV_GAIN, GAIN_SHIFT));
    y_out = int'(floor_shift(y * INV_GAIN, GAIN_SHIFT));
    phase_out = vectoring ? int'(wrap(z, Z_W) / 16) : 0;
    return in_range;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  string  test_name;
  item_t  rot_queue           [$];
  item_t  vec_queue           [$];
  longint cycle;
  int     errors;
  int     checked;
  int     next_tag;
  real    max_rotation_error;
  real    max_magnitude_error;
  real    max_phase_error;
  int     max_residue;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic real angle_difference(real a, real b);
    real d;
    d = a - b;
    while (d > 32768.0) d -= 65536.0;
    while (d < -32768.0) d += 65536.0;
    return d;
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic void check_rotation(item_t item);
    int  x_ref;
    int  y_ref;
    int  phase_ref;
    real theta;
    real x_exact;
    real y_exact;
    real error;

    if (!model(1'b0, item.x, item.y, item.angle, x_ref, y_ref, phase_ref)) begin
      fail($sformatf("rotation model left the 20-bit range for (%0d, %0d)", item.x, item.y));
    end
    if (cycle != item.cycle + LATENCY) begin
      fail($sformatf("rotation tag %0d after %0d cycles", item.tag, cycle - item.cycle));
    end
    if (int'(rot_tag) != item.tag) begin
      fail($sformatf("rotation tag %0d, expected %0d", rot_tag, item.tag));
    end
    if (int'(rot_x) != x_ref || int'(rot_y) != y_ref || rot_angle != '0) begin
      fail($sformatf(
           "rotation of (%0d, %0d) by %0d: (%0d, %0d) angle %0d, expected (%0d, %0d)",
           item.x,
           item.y,
           item.angle,
           rot_x,
           rot_y,
           rot_angle,
           x_ref,
           y_ref
           ));
    end

    theta   = 2.0 * PI * real'(item.angle) / 65536.0;
    x_exact = real'(item.x) * $cos(theta) - real'(item.y) * $sin(theta);
    y_exact = real'(item.x) * $sin(theta) + real'(item.y) * $cos(theta);
    error   = magnitude(real'(rot_x) - x_exact);
    if (magnitude(real'(rot_y) - y_exact) > error) error = magnitude(real'(rot_y) - y_exact);
    if (error > max_rotation_error) max_rotation_error = error;
    if (error > ROTATION_TOL) begin
      fail($sformatf(
           "rotation of (%0d, %0d) by %0d: (%0d, %0d), exact (%.2f, %.2f)",
           item.x,
           item.y,
           item.angle,
           rot_x,
           rot_y,
           x_exact,
           y_exact
           ));
    end
  endfunction

  function automatic void check_vectoring(item_t item);
    int  x_ref;
    int  y_ref;
    int  phase_ref;
    real hypot;
    real phase_exact;
    real error;

    if (!model(1'b1, item.x, item.y, item.angle, x_ref, y_ref, phase_ref)) begin
      fail($sformatf("vectoring model left the 20-bit range for (%0d, %0d)", item.x, item.y));
    end
    if (cycle != item.cycle + LATENCY) begin
      fail($sformatf("vectoring tag %0d after %0d cycles", item.tag, cycle - item.cycle));
    end
    if (int'(vec_tag) != item.tag) begin
      fail($sformatf("vectoring tag %0d, expected %0d", vec_tag, item.tag));
    end
    if (int'(vec_x) != x_ref || int'(vec_y) != y_ref || int'(vec_angle) != phase_ref) begin
      fail($sformatf(
           "vectoring of (%0d, %0d): (%0d, %0d) angle %0d, expected (%0d, %0d) %0d",
           item.x,
           item.y,
           vec_x,
           vec_y,
           vec_angle,
           x_ref,
           y_ref,
           phase_ref
           ));
    end
    if (int'(vec_y) > max_residue) max_residue = int'(vec_y);
    if (-int'(vec_y) > max_residue) max_residue = -int'(vec_y);

    hypot = $sqrt(real'(item.x) * real'(item.x) + real'(item.y) * real'(item.y));
    error = magnitude(real'(vec_x) - hypot);
    if (error > max_magnitude_error) max_magnitude_error = error;
    if (error > MAGNITUDE_TOL) begin
      fail($sformatf("magnitude of (%0d, %0d): %0d, exact %.2f", item.x, item.y, vec_x, hypot));
    end
    if (hypot >= PHASE_MIN_MAGNITUDE) begin
      phase_exact = $atan2(real'(item.y), real'(item.x)) * 65536.0 / (2.0 * PI);
      error = magnitude(angle_difference(real'(vec_angle), phase_exact));
      if (error > max_phase_error) max_phase_error = error;
      if (error > PHASE_TOL) begin
        fail($sformatf(
             "angle of (%0d, %0d): %0d, exact %.2f", item.x, item.y, vec_angle, phase_exact));
      end
    end
  endfunction

  // Outputs are read in the middle of the cycle, after the flops have settled
  always @(negedge clk) begin
    if (rst_n) begin
      if (rot_valid) begin
        if (rot_queue.size() == 0) fail("rotation output without an input");
        else begin
          check_rotation(rot_queue.pop_front());
          checked++;
        end
      end
      if (vec_valid) begin
        if (vec_queue.size() == 0) fail("vectoring output without an input");
        else check_vectoring(vec_queue.pop_front());
      end
      if (rot_queue.size() != 0 && rot_queue[0].cycle + LATENCY < cycle) begin
        fail($sformatf("rotation tag %0d lost", rot_queue[0].tag));
        void'(rot_queue.pop_front());
      end
      if (vec_queue.size() != 0 && vec_queue[0].cycle + LATENCY < cycle) begin
        fail($sformatf("vectoring tag %0d lost", vec_queue[0].tag));
        void'(vec_queue.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: %s (watchdog)", test_name);
      $finish;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // One cycle at the inputs, driven after the falling edge
  task automatic drive(bit valid, int x, int y, int angle);
    item_t item;
    @(negedge clk);
    #0;
    in_valid = valid;
    if (valid) begin
      in_tag   = TAG_W'(next_tag);
      in_x     = IN_W'(x);
      in_y     = IN_W'(y);
      in_angle = ANGLE_W'(angle);
      item     = '{cycle: cycle, tag: next_tag, x: x, y: y, angle: angle};
      rot_queue.push_back(item);
      vec_queue.push_back(item);
      next_tag = (next_tag + 1) % (1 << TAG_W);
    end else begin
      in_tag   = 'x;
      in_x     = 'x;
      in_y     = 'x;
      in_angle = 'x;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) drive(1'b0, 0, 0, 0);
  endtask

  task automatic drive_polar(real radius, real theta, int angle);
    drive(1'b1, $rtoi(radius * $cos(theta)), $rtoi(radius * $sin(theta)), angle);
  endtask

  // Corners: each vector at each angle, back to back
  task automatic run_corners();
    int scales[4] = '{CLARKE_SCALE, PI_SCALE, AXIS_SCALE, 1};
    int angles[21] = '{
        16'h0000,
        16'h1FFF,
        16'h2000,
        16'h2001,
        16'h4000,
        16'h5FFF,
        16'h6000,
        16'h6001,
        16'h8000,
        16'h9FFF,
        16'hA000,
        16'hA001,
        16'hC000,
        16'hDFFF,
        16'hE000,
        16'hE001,
        16'hFFFF,
        16'h0001,
        16'h1000,
        16'h7000,
        16'hF000
    };
    int vectors[$][2];

    vectors.push_back('{0, 0});
    foreach (scales[s]) begin
      vectors.push_back('{scales[s] - 1, 0});
      vectors.push_back('{-scales[s], 0});
      vectors.push_back('{0, scales[s] - 1});
      vectors.push_back('{0, -scales[s]});
    end
    vectors.push_back('{32767, 32767});
    vectors.push_back('{-32768, -32768});
    vectors.push_back('{32767, -32768});
    vectors.push_back('{-32768, 32767});
    vectors.push_back('{43690, 37836});
    vectors.push_back('{-43690, -37836});
    vectors.push_back('{43690, -37836});
    vectors.push_back('{-43690, 37836});
    vectors.push_back('{-1, 0});
    vectors.push_back('{-1, -1});
    vectors.push_back('{0, -1});

    foreach (vectors[v]) begin
      foreach (angles[a]) drive(1'b1, vectors[v][0], vectors[v][1], angles[a]);
    end

    // Full-scale magnitudes at the quadrant edges and in between
    for (int step = 0; step < 256; step++) begin
      drive_polar(real'(CLARKE_SCALE) - 0.5, 2.0 * PI * step / 256.0, step * 256);
      drive_polar(real'(PI_SCALE) - 0.5, 2.0 * PI * (step + 0.5) / 256.0, 16'h2000 + step);
    end
    idle(LATENCY + 2);
  endtask

  task automatic run_random(int count, bit phase_edge);
    int     x;
    int     y;
    int     scale;
    int     floor;
    longint square;
    bit     valid;
    for (int n = 0; n < count;) begin
      valid = (next_rand() % 8) != 0;
      if (!valid) begin
        idle(rand_range(1, 3));
        continue;
      end
      floor = 0;
      if (phase_edge) begin
        scale = 2 * int'(PHASE_MIN_MAGNITUDE);
        floor = int'(PHASE_MIN_MAGNITUDE);
      end else begin
        case (next_rand() % 4)
          0: scale = CLARKE_SCALE;
          1: scale = PI_SCALE;
          2: scale = rand_range(1, AXIS_SCALE);
          default: scale = rand_range(1, 64);
        endcase
      end
      do begin
        x = rand_range(-scale, scale);
        y = rand_range(-scale, scale);
        square = longint'(x) * x + longint'(y) * y;
      end while (square >= longint'(scale) * scale || square < longint'(floor) * floor);
      drive(1'b1, x, y, int'(next_rand() & 16'hFFFF));
      n++;
    end
    idle(LATENCY + 2);
  endtask

  // A reset in mid-stream drops every step in flight
  task automatic run_reset();
    run_random(500, 1'b0);
    for (int n = 0; n < 10; n++) drive(1'b1, rand_range(-1000, 1000), rand_range(-1000, 1000), n);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    rot_queue.delete();
    vec_queue.delete();
    repeat (3) @(negedge clk);
    if (rot_valid || vec_valid) fail("output valid in reset");
    rst_n = 1'b1;
    // A step in the first cycle after reset is served
    drive(1'b1, 1000, -2000, 16'h3000);
    run_random(500, 1'b0);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rand_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(next_rand());

    for (int i = 0; i < ITERATIONS; i++) begin
      atan_table[i] = $rtoi($atan(2.0 ** (-i)) / (2.0 * PI) * 1048576.0 + 0.5);
    end

    errors = 0;
    checked = 0;
    next_tag = 0;
    cycle = 0;
    max_rotation_error = 0.0;
    max_magnitude_error = 0.0;
    max_phase_error = 0.0;
    max_residue = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "corners": run_corners();
      "random": run_random(RANDOM_VECTORS, 1'b0);
      "reset": run_reset();
      "phase_edge": run_random(RANDOM_VECTORS, 1'b1);
      "all": begin
        run_corners();
        run_random(RANDOM_VECTORS, 1'b0);
        run_reset();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle(LATENCY + 2);

    if (rot_queue.size() != 0 || vec_queue.size() != 0) fail("steps left in flight");
    if (checked == 0) fail("no step checked");
    $display("checked %0d vectors", checked);
    $display("MEASURE rotation_error_lsb %.2f", max_rotation_error);
    $display("MEASURE magnitude_error_lsb %.2f", max_magnitude_error);
    $display("MEASURE angle_error_lsb %.2f", max_phase_error);
    $display("MEASURE vectoring_residue_lsb %0d", max_residue);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
