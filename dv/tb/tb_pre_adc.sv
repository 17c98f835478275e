// ADC port, strobe and reset driver

module tb_pre_adc
  import ery_pre_pkg::*;
(
    input  logic             clk,
    input  longint           cycle,
    output logic             rst_n,
    output logic             bx_strobe,
    output logic             bc0,
    output logic             adc_valid,
    output logic             adc_sof,
    output logic [ADC_W-1:0] adc_data,
    output logic             adc_error
);

  typedef struct packed {
    logic             valid;
    logic             sof;
    logic             error;
    logic [ADC_W-1:0] data;
  } beat_t;

  beat_t  beats        [longint];
  bit [1:0] strobes    [longint];
  longint reset_first  [$];
  longint reset_length [$];
  longint beats_driven = 0;
  longint strobes_driven = 0;

  function automatic void add_reset(input longint first, input longint length);
    reset_first.push_back(first);
    reset_length.push_back(length);
  endfunction

  // Flag 0 is a strobe, 1 a strobe with bc0 and 2 a bc0 without a strobe
  function automatic void add_strobe(input longint at, input bit [1:0] flag);
    strobes[at] = flag;
  endfunction

  function automatic void add_beat(input longint at, input logic valid, input logic sof,
                                   input logic error, input logic [ADC_W-1:0] data);
    beats[at] = '{valid: valid, sof: sof, error: error, data: data};
  endfunction

  function automatic bit in_reset(input longint at);
    foreach (reset_first[i]) begin
      if (at >= reset_first[i] && at < reset_first[i] + reset_length[i]) return 1;
    end
    return 0;
  endfunction

  initial begin
    rst_n = 1'b0;
    bx_strobe = 1'b0;
    bc0 = 1'b0;
    adc_valid = 1'b0;
    adc_sof = 1'b0;
    adc_data = '0;
    adc_error = 1'b0;
  end

  // Drive the values of the next cycle
  always @(posedge clk) begin
    longint next;
    next = cycle + 1;
    rst_n <= !in_reset(next);
    bx_strobe <= strobes.exists(next) && strobes[next] != 2'd2;
    bc0 <= strobes.exists(next) && strobes[next] != 2'd0;
    if (strobes.exists(next) && strobes[next] != 2'd2) strobes_driven++;
    if (beats.exists(next)) begin
      adc_valid <= beats[next].valid;
      adc_sof <= beats[next].sof;
      adc_error <= beats[next].error;
      adc_data <= beats[next].data;
      beats_driven++;
    end else begin
      adc_valid <= 1'b0;
      adc_sof <= 1'b0;
      adc_error <= 1'b0;
      adc_data <= '0;
    end
  end

endmodule
