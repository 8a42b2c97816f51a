// Source front end registers: recover, state, events and statistics.
`include "cm_widths.vh"

module cm_sfe_regs (
    input wire clk,
    input wire rst_n,
    input wire rb_valid,
    input wire rb_write,
    input wire [`CM_FUNC_W-1:0] rb_func,
    input wire [15:0] rb_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every field of these registers sits in byte 0.
    input wire [31:0] rb_wdata,
    input wire [3:0] rb_be,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`CM_NSRC*`CM_SRC_ST_W-1:0] src_state,
    input wire [`CM_NSRC-1:0] state_change,
    input wire [`CM_NSRC*`CM_NSTATS*`CM_WORD_W-1:0] stats,  // counter r of source s at word 4s + r
    output wire sfe_rb_hit,
    output wire [31:0] sfe_rb_rdata,
    output wire [`CM_NSRC-1:0] recover
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSTATS = CM_NSTATS * CM_NSRC;

  // DECODE
  wire                 func_pf = rb_func == 6'd0;
  wire                 func_ok = rb_func < CM_NFUNC;
  wire                 hit_health = func_ok && (rb_addr == CM_FN_HEALTH);
  wire                 hit_ctrl = func_pf && (rb_addr == CM_SRC_CTRL);
  wire                 hit_state = func_pf && (rb_addr == CM_SRC_STATE);
  wire                 hit_event = func_pf && (rb_addr == CM_SRC_EVENT);

  reg     [NSTATS-1:0] hit_stats;
  reg     [      31:0] stats_data;
  reg     [      15:0] stats_addr;
  integer              stat_index;

  always @(*) begin
    stats_data = 32'd0;
    stats_addr = CM_SRC_STATS;
    for (stat_index = 0; stat_index < NSTATS; stat_index = stat_index + 1) begin
      hit_stats[stat_index] = func_pf && (rb_addr == stats_addr);
      if (hit_stats[stat_index]) stats_data = stats_data | stats[CM_WORD_W*stat_index+:CM_WORD_W];
      stats_addr = stats_addr + 16'd4;
    end
  end

  wire hit = hit_health || hit_ctrl || hit_state || hit_event || (|hit_stats);
  wire write_lo = rb_valid && rb_write && rb_be[0];

  // EVENTS AND RECOVER
  reg [CM_NSRC-1:0] event_q;
  reg [CM_NSRC-1:0] recover_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q   <= {CM_NSRC{1'b0}};
      recover_q <= {CM_NSRC{1'b0}};
    end else begin
      recover_q <= (write_lo && hit_ctrl) ? rb_wdata[CM_NSRC-1:0] : {CM_NSRC{1'b0}};
      if (write_lo && hit_event) event_q <= (event_q & ~rb_wdata[CM_NSRC-1:0]) | state_change;
      else event_q <= event_q | state_change;
    end
  end

  // READ DATA
  reg [31:0] read_data;

  always @(*) begin
    read_data = stats_data;
    if (hit_health || hit_state) read_data = {{(32 - CM_NSRC * CM_SRC_ST_W) {1'b0}}, src_state};
    if (hit_event) read_data = {{(32 - CM_NSRC) {1'b0}}, event_q};
  end

  reg        hit_q;
  reg [31:0] rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q   <= 1'b0;
      rdata_q <= 32'd0;
    end else begin
      hit_q   <= rb_valid && hit;
      rdata_q <= (rb_valid && !rb_write) ? read_data : 32'd0;
    end
  end

  assign sfe_rb_hit   = hit_q;
  assign sfe_rb_rdata = rdata_q;
  assign recover      = recover_q;

endmodule
