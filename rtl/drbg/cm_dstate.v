// State store: key and V of every instance under SECDED in two RAM macros.
`include "cm_drbg_widths.vh"

module cm_dstate (
    input wire clk,
    input wire rst_n,

    // READS
    input  wire                        dseq_dstate_rd_valid,
    output wire                        dstate_dseq_rd_ready,
    input  wire [ `CM_DRBG_INST_W-1:0] dseq_dstate_rd_row,
    output reg                         dstate_dseq_rd_valid,
    output reg  [  `CM_DRBG_KEY_W-1:0] dstate_dseq_rd_key,
    output reg  [`CM_DRBG_BLOCK_W-1:0] dstate_dseq_rd_v,
    output reg                         dstate_dseq_rd_double,

    // WRITES
    input wire                        dseq_dstate_wr_valid,
    input wire [ `CM_DRBG_INST_W-1:0] dseq_dstate_wr_row,
    input wire [  `CM_DRBG_KEY_W-1:0] dseq_dstate_wr_key,
    input wire [`CM_DRBG_BLOCK_W-1:0] dseq_dstate_wr_v,

    // STATUS
    output reg dstate_init_done,
    output reg dstate_stat_single,
    output reg dstate_stat_double
);

  // The include file is shared by every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 64;
  localparam STATE_W = CM_DRBG_KEY_W + CM_DRBG_BLOCK_W;
  localparam NWORDS = CM_DRBG_STATE_WORDS;
  localparam CODE_W = CM_DRBG_STATE_CODE_W;
  localparam NRAMS = 2;
  localparam RAM_W = 256;
  localparam RAM_WORDS = NWORDS / NRAMS;
  localparam RAM_USED_W = RAM_WORDS * CODE_W;
  localparam PAD_W = RAM_W - RAM_USED_W;
  localparam LAST_ROW = CM_DRBG_STATE_ROWS - 1;

  // ZEROING AFTER RESET
  // A write from the sequencer is always taken, so it holds the zeroing back
  // for a cycle rather than being lost.
  reg [CM_DRBG_INST_W-1:0] init_row_q;

  wire init_write = !dstate_init_done && !dseq_dstate_wr_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q       <= {CM_DRBG_INST_W{1'b0}};
      dstate_init_done <= 1'b0;
    end else if (init_write) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == LAST_ROW[CM_DRBG_INST_W-1:0]) begin
        dstate_init_done <= 1'b1;
      end
    end
  end

  // PORT SELECT
  wire                      read_take = dseq_dstate_rd_valid && dstate_dseq_rd_ready;
  wire                      ram_ce = dseq_dstate_wr_valid || init_write || read_take;
  wire                      ram_we = dseq_dstate_wr_valid || init_write;
  wire [CM_DRBG_INST_W-1:0] ram_addr;

  assign dstate_dseq_rd_ready = dstate_init_done && !dseq_dstate_wr_valid;
  assign ram_addr = dseq_dstate_wr_valid ? dseq_dstate_wr_row :
                    init_write ? init_row_q : dseq_dstate_rd_row;

  // ENCODE
  // Words 0 and 1 hold V, words 2 to 5 the key, low bits first.
  wire [      STATE_W-1:0] write_state;
  wire [NWORDS*CODE_W-1:0] write_code;

  assign write_state = dseq_dstate_wr_valid ? {dseq_dstate_wr_key, dseq_dstate_wr_v} :
                       {STATE_W{1'b0}};

  genvar w;
  generate
    for (w = 0; w < NWORDS; w = w + 1) begin : g_enc
      cm_secded72_enc u_enc (
          .data(write_state[w*WORD_W+:WORD_W]),
          .code(write_code[w*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // RAMS
  // Three code words sit side by side in each RAM row, and the top bits are
  // written zero and never read.
  wire [NWORDS*CODE_W-1:0] read_code;

  genvar r;
  generate
    for (r = 0; r < NRAMS; r = r + 1) begin : g_ram
      /* verilator lint_off UNUSEDSIGNAL */
      wire [RAM_W-1:0] rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      cm_ram_sp #(
          .DEPTH(CM_DRBG_STATE_ROWS),
          .WIDTH(RAM_W),
          .AW   (CM_DRBG_INST_W)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata({{PAD_W{1'b0}}, write_code[r*RAM_USED_W+:RAM_USED_W]}),
          .rdata(rdata)
      );

      assign read_code[r*RAM_USED_W+:RAM_USED_W] = rdata[RAM_USED_W-1:0];
    end
  endgenerate

  // DECODE
  // The macro output is only defined in the cycle after a read, so nothing
  // below looks at it in other cycles.
  reg                read_s1;
  wire [STATE_W-1:0] read_state;
  wire [ NWORDS-1:0] word_single;
  wire [ NWORDS-1:0] word_double;

  generate
    for (w = 0; w < NWORDS; w = w + 1) begin : g_dec
      cm_secded72_dec u_dec (
          .code  (read_code[w*CODE_W+:CODE_W]),
          .data  (read_state[w*WORD_W+:WORD_W]),
          .single(word_single[w]),
          .double(word_double[w])
      );
    end
  endgenerate

  wire read_single = |word_single;
  wire read_double = |word_double;

  // READ PIPELINE
  // A double error anywhere zeroes the whole state shown, and a read with
  // both kinds of error counts only as a double error.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1               <= 1'b0;
      dstate_dseq_rd_valid  <= 1'b0;
      dstate_dseq_rd_key    <= {CM_DRBG_KEY_W{1'b0}};
      dstate_dseq_rd_v      <= {CM_DRBG_BLOCK_W{1'b0}};
      dstate_dseq_rd_double <= 1'b0;
      dstate_stat_single    <= 1'b0;
      dstate_stat_double    <= 1'b0;
    end else begin
      read_s1              <= read_take;
      dstate_dseq_rd_valid <= read_s1;
      dstate_stat_single   <= read_s1 && read_single && !read_double;
      dstate_stat_double   <= read_s1 && read_double;
      if (read_s1) begin
        dstate_dseq_rd_key    <= read_double ? {CM_DRBG_KEY_W{1'b0}} : read_state[STATE_W-1-:CM_DRBG_KEY_W];
        dstate_dseq_rd_v <= read_double ? {CM_DRBG_BLOCK_W{1'b0}} : read_state[CM_DRBG_BLOCK_W-1:0];
        dstate_dseq_rd_double <= read_double;
      end
    end
  end

endmodule
