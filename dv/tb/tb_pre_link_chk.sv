// Tower link checker

module tb_pre_link_chk
  import ery_pkg::*;
  import tb_pre_pkg::*;
#(
    parameter string NAME = "core",
    parameter int REPORT_LIMIT = 40
) (
    input logic              clk,
    input longint            cycle,
    input logic              valid,
    input logic              start,
    input logic [LINK_W-1:0] data
);

  localparam int WORDS = 10;

  logic [LINK_W-1:0] words       [longint];
  bit                starts      [longint];
  int                frame_at    [longint];
  bit                dont_care   [longint];
  pre_frame_t            frames      [$];
  string             case_name = "-";
  longint            end_cycle = -1;
  bit                enabled = 0;

  int                errors = 0;
  int                reported = 0;
  longint            frames_seen = 0;
  longint            frames_whole = 0;
  longint            words_checked = 0;
  longint            idle_checked = 0;
  longint            latency_min = 64'h7fff_ffff_ffff_ffff;
  longint            latency_max = -1;

  function automatic void add_word(input longint at, input bit is_start, input logic [LINK_W-1:0] value);
    words[at] = value;
    starts[at] = is_start;
  endfunction

  function automatic void add_frame(input pre_frame_t frame);
    for (int k = 0; k < frame.length; k++) frame_at[frame.header+k] = frames.size();
    frames.push_back(frame);
  endfunction

  function automatic void add_dont_care(input longint at);
    dont_care[at] = 1;
  endfunction

  function automatic void mismatch(input string crossing, input string word, input string expected,
                                   input string actual, input string settings);
    errors++;
    if (reported < REPORT_LIMIT) begin
      $error("MISMATCH case=%s cycle=%0d crossing=%s link=%s word=%s expected=%s actual=%s settings=%s",
             case_name, cycle, crossing, NAME, word, expected, actual, settings);
    end else if (reported == REPORT_LIMIT) begin
      $error("tb: further mismatches of the %s link are counted, not printed", NAME);
    end
    reported++;
  endfunction

  // Judge the link in every cycle up to the end
  always @(posedge clk) begin
    int index;
    int word;
    if (enabled && cycle <= end_cycle && !dont_care.exists(cycle)) begin
      if (words.exists(cycle)) begin
        index = frame_at.exists(cycle) ? frame_at[cycle] : -1;
        word = index >= 0 ? int'(cycle - frames[index].header) : -1;
        if (valid !== 1'b1 || start !== starts[cycle] || data !== words[cycle]) begin
          mismatch(index >= 0 ? $sformatf("%0d", frames[index].crossing) : "-", $sformatf("%0d", word),
                   $sformatf("v1s%0d:%016h", starts[cycle], words[cycle]),
                   $sformatf("v%bs%b:%016h", valid, start, data),
                   index >= 0 ? frames[index].settings : "-");
        end
        if (word == 0 && valid === 1'b1 && start === 1'b1) begin
          frames_seen++;
          if (cycle - frames[index].beat7 < latency_min) latency_min = cycle - frames[index].beat7;
          if (cycle - frames[index].beat7 > latency_max) latency_max = cycle - frames[index].beat7;
        end
        if (index >= 0 && word == WORDS - 1) frames_whole++;
        words_checked++;
      end else begin
        if (valid !== 1'b0 || start !== 1'b0 || data !== '0) begin
          mismatch("-", "-", "idle", $sformatf("v%bs%b:%016h", valid, start, data), "-");
        end
        idle_checked++;
      end
    end
  end

  function automatic void summary();
    $display("tb: %s link: %0d frames expected, %0d headers seen, %0d whole frames, %0d words and %0d idle cycles checked, %0d errors",
             NAME, frames.size(), frames_seen, frames_whole, words_checked, idle_checked, errors);
    if (latency_max >= 0)
      $display("tb: %s link: header cycle minus beat 7 cycle from %0d to %0d cycles", NAME, latency_min,
               latency_max);
    if (frames_seen != frames.size()) begin
      errors++;
      $error("tb: %s link: %0d of %0d frames seen", NAME, frames_seen, frames.size());
    end
  endfunction

endmodule
