// AXI4-Stream readout sink

module tb_axis_sink (
    input  logic   clk,
    input  longint cycle,
    input  logic   rst_n,
    input  logic   tvalid,
    input  logic   tlast,
    output logic   tready
);

  localparam int PERCENT = 100;
  localparam longint UNKNOWN = -1;

  typedef struct {
    longint from;
    int           percent;
  } change_t;

  change_t     changes                 [$];
  int          ready_percent = PERCENT;
  longint      words = 0;
  longint      stalls = 0;
  bit          pattern = 0;
  int unsigned pattern_seed = 0;
  longint      origin = UNKNOWN;

  initial tready = 1'b0;

  // Use a new ready probability from cycle from on
  task automatic set_ready_percent(input longint from, input int percent);
    changes.push_back('{from : from, percent: percent});
  endtask

  // Take ready from the fixed pattern, counted from the first crossing, instead of at random.
  // The model computes the same function.
  task automatic use_pattern(input int unsigned seed);
    pattern = 1;
    pattern_seed = seed;
  endtask

  task automatic set_origin(input longint at);
    if (origin == UNKNOWN) origin = at;
  endtask

  function automatic bit pattern_ready(input longint at, input int percent);
    int unsigned x;
    x = int'(at) * 32'h9E3779B1 + pattern_seed * 32'h85EBCA77 + 32'h165667B1;
    x ^= x >> 15;
    x *= 32'h2C1B3C6D;
    x ^= x >> 12;
    x *= 32'h297A2D39;
    x ^= x >> 15;
    return (x % PERCENT) < percent;
  endfunction

  always @(posedge clk) begin
    if (rst_n && tvalid === 1'b1) begin
      if (tready) words++;
      else stalls++;
    end
    while (changes.size() != 0 && changes[0].from <= cycle + 1) begin
      ready_percent = changes[0].percent;
      void'(changes.pop_front());
    end
    if (!pattern) tready <= ($urandom % PERCENT) < ready_percent;
    else if (origin == UNKNOWN || cycle + 1 < origin) tready <= 1'b0;
    else tready <= pattern_ready(cycle + 1 - origin, ready_percent);
  end

endmodule
