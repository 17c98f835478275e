// Register-file access to a one-port RAM

module ery_ram_rmw
  import ery_pkg::*;
#(
    parameter  int ROW_W        = 256,
    localparam int ROW_WORDS    = ROW_W / APB_DATA_W,
    localparam int WORD_INDEX_W = $clog2(ROW_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // The RAM's owner reads in this cycle, so the access must wait
    input logic owner_read,

    // One request at a time, held until ack; the owner addresses the RAM
    input  logic                    req,
    input  logic                    write,
    input  logic [WORD_INDEX_W-1:0] word,
    input  logic [  APB_DATA_W-1:0] wdata,
    input  logic [  APB_STRB_W-1:0] wstrb,
    output logic                    ack,
    output logic [  APB_DATA_W-1:0] rdata,

    // RAM cycles of the access, in cycles the owner leaves free
    output logic             ram_read,
    output logic             ram_write,
    output logic [ROW_W-1:0] ram_wdata,
    input  logic [ROW_W-1:0] ram_rdata
);

  localparam int BYTE_W = 8;

  ram_access_e state;
  logic [APB_DATA_W-1:0] read_word;

  // Start no RAM cycle in a reset, since a request may be held through it
  assign ram_read  = rst_n && state == RAM_ACCESS_IDLE && req && !owner_read;
  assign ram_write = rst_n && state == RAM_ACCESS_WRITE && !owner_read;

  // Request sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RAM_ACCESS_IDLE;
    end else begin
      unique case (state)
        RAM_ACCESS_IDLE: begin
          if (ram_read) begin
            state <= RAM_ACCESS_READ;
          end
        end
        RAM_ACCESS_READ: begin
          state <= write ? RAM_ACCESS_WRITE : RAM_ACCESS_ACK;
        end
        RAM_ACCESS_WRITE: begin
          if (ram_write) begin
            state <= RAM_ACCESS_ACK;
          end
        end
        RAM_ACCESS_ACK: begin
          state <= RAM_ACCESS_IDLE;
        end
        default: begin
          state <= RAM_ACCESS_IDLE;
        end
      endcase
    end
  end

  // Merge the word into the row that was read
  always_ff @(posedge clk) begin
    if (state == RAM_ACCESS_READ) begin
      for (int index = 0; index < ROW_WORDS; index++) begin
        for (int lane = 0; lane < APB_STRB_W; lane++) begin
          if (word == WORD_INDEX_W'(index) && wstrb[lane]) begin
            ram_wdata[APB_DATA_W*index+BYTE_W*lane+:BYTE_W] <= wdata[BYTE_W*lane+:BYTE_W];
          end else begin
            ram_wdata[APB_DATA_W*index+BYTE_W*lane+:BYTE_W] <=
                ram_rdata[APB_DATA_W*index+BYTE_W*lane+:BYTE_W];
          end
        end
      end
    end
  end

  // Read data and acknowledge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_word <= '0;
    end else if (state == RAM_ACCESS_READ && !write) begin
      read_word <= ram_rdata[APB_DATA_W*word+:APB_DATA_W];
    end else begin
      read_word <= '0;
    end
  end

  assign ack   = state == RAM_ACCESS_ACK;
  assign rdata = read_word;

endmodule
