// Object and sum wait

module ery_ro_wait
  import ery_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Crossing results as they arrive
    ery_olr_if.dst  objects_in,
    ery_sums_if.dst sums_in,

    // The same results FRAME_WAIT cycles later
    ery_olr_if.src  objects_out,
    ery_sums_if.src sums_out
);

  localparam int ENTRIES = 2;

  // Keep two crossings rather than a shift of every bit. An entry is written again two crossings
  // later, which must not come before it is read.
  if (FRAME_WAIT < 1 || FRAME_WAIT > ENTRIES * XING_CYCLES) begin : g_bad_wait
    $error(
        "FRAME_WAIT (%0d) must be 1 to %0d cycles for a store of %0d crossings",
        FRAME_WAIT,
        ENTRIES * XING_CYCLES,
        ENTRIES
    );
  end

  // Stored crossings
  sideband_t [ENTRIES-1:0] objects_sb;
  jet_t [ENTRIES-1:0][OUT_JETS-1:0] objects_jets;
  eg_t [ENTRIES-1:0][OUT_EGS-1:0] objects_egs;
  sideband_t [ENTRIES-1:0] sums_sb;
  sums_t [ENTRIES-1:0] sums_sums;
  oot_counts_t [ENTRIES-1:0] sums_oot;

  // Entries written next, and the strobes with their entries on the way out
  logic objects_write;
  logic sums_write;
  logic [FRAME_WAIT-1:0] objects_due;
  logic [FRAME_WAIT-1:0] objects_entry;
  logic [FRAME_WAIT-1:0] sums_due;
  logic [FRAME_WAIT-1:0] sums_entry;

  // Store each crossing in the other entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      objects_write <= 1'b0;
      sums_write    <= 1'b0;
    end else begin
      if (objects_in.sb.valid) begin
        objects_write <= !objects_write;
      end
      if (sums_in.sb.valid) begin
        sums_write <= !sums_write;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (objects_in.sb.valid) begin
      objects_sb[objects_write]   <= objects_in.sb;
      objects_jets[objects_write] <= objects_in.jets;
      objects_egs[objects_write]  <= objects_in.egs;
    end
    if (sums_in.sb.valid) begin
      sums_sb[sums_write]   <= sums_in.sb;
      sums_sums[sums_write] <= sums_in.sums;
      sums_oot[sums_write]  <= sums_in.oot;
    end
  end

  // Delay the strobes and their entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      objects_due   <= '0;
      objects_entry <= '0;
      sums_due      <= '0;
      sums_entry    <= '0;
    end else begin
      for (int stage = FRAME_WAIT - 1; stage > 0; stage--) begin
        objects_due[stage]   <= objects_due[stage-1];
        objects_entry[stage] <= objects_entry[stage-1];
        sums_due[stage]      <= sums_due[stage-1];
        sums_entry[stage]    <= sums_entry[stage-1];
      end
      objects_due[0]   <= objects_in.sb.valid;
      objects_entry[0] <= objects_write;
      sums_due[0]      <= sums_in.sb.valid;
      sums_entry[0]    <= sums_write;
    end
  end

  // Read the entry when its strobe comes out
  assign objects_out.sb   = objects_due[FRAME_WAIT-1] ? objects_sb[objects_entry[FRAME_WAIT-1]] : '0;
  assign objects_out.jets = objects_jets[objects_entry[FRAME_WAIT-1]];
  assign objects_out.egs  = objects_egs[objects_entry[FRAME_WAIT-1]];
  assign sums_out.sb      = sums_due[FRAME_WAIT-1] ? sums_sb[sums_entry[FRAME_WAIT-1]] : '0;
  assign sums_out.sums    = sums_sums[sums_entry[FRAME_WAIT-1]];
  assign sums_out.oot     = sums_oot[sums_entry[FRAME_WAIT-1]];

endmodule
