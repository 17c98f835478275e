// CORDIC unit testbench

module tb_gl_cordic #(
    parameter int W = ery_gl_pkg::GL_MET_W
);
  import ery_gl_pkg::*;
  import tb_gl_cordic_ref_pkg::*;

  localparam int SIDE_W = 32;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam longint MAX = (longint'(1) << (W - 1)) - 1;
  localparam longint MIN = -(longint'(1) << (W - 1));
  localparam longint MAG_LIMIT = (longint'(1) << W) - 1;

  typedef struct {
    longint x;
    longint y;
    bit sat;
  } vector_t;

  typedef struct {
    int unsigned due;
    int index;
    longint mag;
    int phi;
    bit sat;
  } result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;
  int accuracy_errors = 0;
  int checked = 0;
  int latency;
  string test_name;
  int vectors;

  vector_t stimulus[$];
  vector_t sent[int];
  result_t expected[$];

  logic in_valid = 1'b0;
  logic [SIDE_W-1:0] in_side = '0;
  logic signed [W-1:0] in_x = '0;
  logic signed [W-1:0] in_y = '0;
  logic in_sat = 1'b0;
  logic in_mark = 1'b0;
  logic out_mark;
  logic out_valid;
  logic [SIDE_W-1:0] out_side;
  logic [W-1:0] mag;
  logic [GL_ANGLE_W-1:0] phi;
  logic sat;

  ery_gl_cordic #(
      .W(W),
      .SIDE_W(SIDE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_side(in_side),
      .in_x(in_x),
      .in_y(in_y),
      .in_sat(in_sat),
      .in_mark(in_mark),
      .mark_clear(1'b0),
      .out_valid(out_valid),
      .out_side(out_side),
      .mag(mag),
      .phi(phi),
      .sat(sat),
      .out_mark(out_mark)
  );

  always #1 clk = !clk;

  tb_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

  always @(posedge clk) cycle++;

  // Compare the definitions of the angle steps and the gain with the listed values
  task automatic check_constants();
    for (int i = 0; i < STEPS; i++) begin
      if (atan_step(i) != LISTED_ATAN[i]) begin
        $error("ATAN[%0d] is %0d by its definition, the specification lists %0d", i,
               atan_step(i), LISTED_ATAN[i]);
        errors++;
      end
    end
    if (gain_value() != LISTED_GAIN) begin
      $error("the gain is %0d by its definition, the specification lists %0d", gain_value(),
             LISTED_GAIN);
      errors++;
    end
  endtask

  function automatic result_t reference(vector_t vector);
    result_t result;
    cordic_result_t value;
    value = cordic(W, vector.x, vector.y, vector.sat);
    result.mag = value.mag;
    result.phi = value.phi;
    result.sat = vector.sat;
    return result;
  endfunction

  // Check an unsaturated result against the float vector
  task automatic check_accuracy(vector_t vector, logic [W-1:0] magnitude,
                                logic [GL_ANGLE_W-1:0] angle);
    if (!magnitude_within(vector.x, vector.y, longint'(magnitude))) begin
      $error("(%0d, %0d): magnitude %0d is outside its bound", vector.x, vector.y, magnitude);
      accuracy_errors++;
    end
    if (!phi_within(vector.x, vector.y, int'(angle))) begin
      $error("(%0d, %0d): phi %0d is outside its bound", vector.x, vector.y, angle);
      accuracy_errors++;
    end
  endtask

  function automatic longint clamp(longint value);
    return value > MAX ? MAX : value < MIN ? MIN : value;
  endfunction

  function automatic void add(longint x, longint y, bit saturated = 1'b0);
    vector_t vector;
    vector.x = clamp(x);
    vector.y = clamp(y);
    vector.sat = saturated;
    stimulus.push_back(vector);
  endfunction

  // Draw a component with a random number of significant bits
  function automatic longint random_component();
    int bits;
    longint value;
    bits = $urandom_range(W - 1);
    value = longint'({$urandom, $urandom}) & ((longint'(1) << bits) - 1);
    return $urandom_range(1) ? -value - longint'($urandom_range(1)) : value;
  endfunction

  // Queue the corner vectors
  task automatic add_corners();
    longint sizes[$] = '{1, 2, 3, 31, 32, 33, 1000, 65535, 65536, MAX / 3, MAX - 1, MAX};
    for (int x = -3; x <= 3; x++) begin
      for (int y = -3; y <= 3; y++) begin
        add(x, y);
      end
    end
    foreach (sizes[i]) begin
      longint a = sizes[i];
      add(a, 0);
      add(-a, 0);
      add(0, a);
      add(0, -a);
      add(a, a);
      add(-a, a);
      add(-a, -a);
      add(a, -a);
      add(a, a - 1);
      add(a - 1, a);
      add(-a, a - 1);
      add(-(a - 1), -a);
      add(a, -(a - 1));
    end
    add(MIN, 0);
    add(0, MIN);
    add(MIN, MIN);
    add(MIN, MAX);
    add(MAX, MIN);
    add(MAX, MAX);
    add(MIN, 1);
    add(1, MIN);
    add(0, 0, 1'b1);
    add(MAX, MAX, 1'b1);
    add(MIN, MIN, 1'b1);
    add(-5, 7, 1'b1);
    add(0, MAX, 1'b1);
    for (int i = 0; i < 20; i++) begin
      add(random_component(), random_component(), 1'b1);
    end
  endtask

  task automatic add_random(int count);
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(9))
        0: add(random_component(), 0);
        1: add(0, random_component());
        2: begin
          longint a = random_component();
          add(a, $urandom_range(1) ? a : -a);
        end
        3: add(random_component(), random_component(), 1'b1);
        default: add(random_component(), random_component());
      endcase
    end
  endtask

  // Drive the queued vectors with random gaps, most of them back to back
  task automatic drive_all();
    int index = 0;
    while (stimulus.size() != 0) begin
      vector_t vector = stimulus.pop_front();
      result_t result = reference(vector);
      @(negedge clk);
      in_valid = 1'b1;
      in_side = SIDE_W'(index);
      in_mark = ^index;
      in_x = W'(vector.x);
      in_y = W'(vector.y);
      in_sat = vector.sat;
      result.index = index;
      result.due = cycle + latency;
      sent[index] = vector;
      expected.push_back(result);
      index++;
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(3, 1)) begin
          @(negedge clk);
          in_valid = 1'b0;
          in_x = W'({$urandom, $urandom});
          in_y = W'({$urandom, $urandom});
          in_sat = 1'($urandom);
        end
      end
      if (index % 2000 == 0) begin
        $display("[%0d] %0d vectors driven, %0d checked", cycle, index, checked);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // Compare every output cycle with the reference
  always @(negedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        if (expected.size() == 0 || expected[0].due != cycle) begin
          $error("cycle %0d: unexpected result", cycle);
          errors++;
        end else begin
          automatic result_t result = expected.pop_front();
          automatic vector_t vector = sent[result.index];
          if (out_side !== SIDE_W'(result.index) || out_mark !== ^result.index
              || mag !== W'(result.mag)
              || phi !== GL_ANGLE_W'(result.phi) || sat !== result.sat) begin
            $error("(%0d, %0d, sat %0d): side %0d mag %0d phi %0d sat %0d, expected side %0d mag %0d phi %0d",
                   vector.x, vector.y, vector.sat, out_side, mag, phi, sat, result.index,
                   result.mag, result.phi);
            errors++;
          end
          if (!vector.sat) begin
            check_accuracy(vector, mag, phi);
          end
          checked++;
        end
      end else if (expected.size() != 0 && expected[0].due == cycle) begin
        $error("cycle %0d: missing result of vector %0d", cycle, expected[0].index);
        errors++;
        void'(expected.pop_front());
      end
    end
  end

  // Reset with vectors in flight
  task automatic run_reset(int count);
    for (int n = 0; n < count; n++) begin
      add_random(40);
      fork
        drive_all();
        begin
          repeat ($urandom_range(30, 5)) @(negedge clk);
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      in_valid = 1'b0;
      stimulus.delete();
      expected.delete();
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n = 1'b1;
      repeat (latency + 2) begin
        @(negedge clk);
        if (out_valid !== 1'b0) begin
          $error("cycle %0d: a result came out of a vector sent before reset", cycle);
          errors++;
        end
      end
      add_random(20);
      drive_all();
      repeat (latency + 2) @(negedge clk);
      $display("[%0d] reset %0d of %0d done, %0d vectors checked", cycle, n + 1, count, checked);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("vectors=%d", vectors)) begin
      vectors = 2000;
    end
    latency = dut.LATENCY;
    $display("CORDIC test %s, W = %0d, latency %0d cycles", test_name, W, latency);
    check_constants();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "corners": begin
        add_corners();
        $display("[%0d] %0d corner vectors", cycle, stimulus.size());
        drive_all();
      end
      "random": begin
        add_random(vectors);
        drive_all();
      end
      "reset": run_reset(vectors);
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    repeat (latency + 4) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%0d results never came out", expected.size());
      errors++;
    end
    if (checked == 0) begin
      $error("no result was checked");
      errors++;
    end
    $display("%0d results checked, %0d mismatches, %0d outside the accuracy bounds", checked,
             errors, accuracy_errors);
    if (errors == 0 && accuracy_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
