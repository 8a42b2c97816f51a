// CTR_DRBG engine registers: control, settings, statistics and instance status.
`include "cm_drbg_widths.vh"

module cm_dcmd_regs (
    input wire clk,
    input wire rst_n,

    // REGISTER PORT
    input  wire                       reg_valid,
    output wire                       reg_ready,
    input  wire                       reg_write,
    input  wire [`CM_DRBG_REG_AW-1:0] reg_addr,
    input  wire [               31:0] reg_wdata,
    output wire                       reg_rvalid,
    output wire [               31:0] reg_rdata,

    // STATUS IN
    input wire                                        dkat_busy,
    input wire                                        dkat_fail,
    input wire                                        engine_idle,
    input wire [`CM_DRBG_NINST*`CM_DRBG_ISTATE_W-1:0] dseq_inst_state,
    input wire [                2*`CM_DRBG_NINST-1:0] held,

    // EVENTS
    input wire                         cmd_taken,
    input wire                         beat_dropped,
    input wire                         drsp_stat_valid,
    input wire [`CM_DRBG_STATUS_W-1:0] drsp_stat_status,
    input wire                         drsp_stat_block,
    input wire                         dseed_stat_used,
    input wire                         dseed_stat_fail,
    input wire                         dseed_stat_late,
    input wire                         dstate_stat_single,
    input wire                         dstate_stat_double,
    input wire [   `CM_DRBG_NFUNC-1:0] flr_done,

    // SETTINGS OUT
    output wire [    `CM_DRBG_CTR_W-1:0] dcmd_interval,
    output wire [`CM_DRBG_TIMEOUT_W-1:0] dcmd_seed_timeout,
    output wire                          dcmd_kat_run
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSTATS = CM_DRBG_NSTATS;
  localparam NFUNC = CM_DRBG_NFUNC;
  localparam FLR_SUM_W = 6;
  localparam [7:0] W_CTRL = CM_DRBG_R_CTRL[9:2];
  localparam [7:0] W_STATUS = CM_DRBG_R_STATUS[9:2];
  localparam [7:0] W_INTERVAL_LO = CM_DRBG_R_INTERVAL_LO[9:2];
  localparam [7:0] W_INTERVAL_HI = CM_DRBG_R_INTERVAL_HI[9:2];
  localparam [7:0] W_SEED_TIMEOUT = CM_DRBG_R_SEED_TIMEOUT[9:2];
  localparam [3:0] STATS_PAGE = CM_DRBG_R_STATS[9:6];
  localparam [1:0] INST_PAGE = CM_DRBG_R_INST[9:8];
  localparam [5:0] LAST_INST = NFUNC - 1;

  // Bits 1:0 of the address are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CM_DRBG_REG_AW-1:0] addr = reg_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] word = addr[9:2];
  // Ready rises in the first cycle out of reset, so no request is taken in
  // reset and lost.
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  wire take = reg_valid && ready_q;
  wire write = take && reg_write;
  wire read = take && !reg_write;

  // SETTINGS
  // The low half of the interval waits in a shadow until the high half is
  // written, so a change never shows half written.
  reg [CM_DRBG_CTR_W-1:0] interval_q;
  reg [31:0] interval_lo_q;
  reg [CM_DRBG_TIMEOUT_W-1:0] timeout_q;
  reg kat_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q <= CM_DRBG_INTERVAL_RESET;
      interval_lo_q <= CM_DRBG_INTERVAL_RESET[31:0];
      timeout_q <= CM_DRBG_TIMEOUT_RESET;
      kat_run_q <= 1'b0;
    end else begin
      kat_run_q <= write && (word == W_CTRL) && reg_wdata[0];
      if (write && word == W_INTERVAL_LO) begin
        interval_lo_q <= reg_wdata;
      end
      if (write && word == W_INTERVAL_HI) begin
        interval_q <= {reg_wdata[CM_DRBG_CTR_W-33:0], interval_lo_q};
      end
      if (write && word == W_SEED_TIMEOUT) begin
        timeout_q <= reg_wdata[CM_DRBG_TIMEOUT_W-1:0];
      end
    end
  end

  assign dcmd_interval     = interval_q;
  assign dcmd_seed_timeout = timeout_q;
  assign dcmd_kat_run      = kat_run_q;

  // EVENTS
  // Events are registered once before the counters, and FLR ends are summed
  // over one more cycle because several functions can finish together.
  reg [CM_DRBG_S_FLRS-1:0] event_q;  // every statistic but FLRS
  reg [NFUNC-1:0] flr_done_q;
  reg [NFUNC-1:0] flr_rise_q;
  reg [FLR_SUM_W-1:0] flr_sum_q;
  reg [FLR_SUM_W-1:0] flr_sum;
  integer f;

  always @(*) begin
    flr_sum = {FLR_SUM_W{1'b0}};
    for (f = 0; f < NFUNC; f = f + 1) begin
      flr_sum = flr_sum + {{(FLR_SUM_W - 1) {1'b0}}, flr_rise_q[f]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q    <= {CM_DRBG_S_FLRS{1'b0}};
      flr_done_q <= {NFUNC{1'b0}};
      flr_rise_q <= {NFUNC{1'b0}};
      flr_sum_q  <= {FLR_SUM_W{1'b0}};
    end else begin
      event_q[CM_DRBG_S_CMDS] <= cmd_taken;
      event_q[CM_DRBG_S_RSP_OK] <= drsp_stat_valid && (drsp_stat_status == CM_DRBG_ST_OK);
      event_q[CM_DRBG_S_RSP_BUSY] <= drsp_stat_valid && (drsp_stat_status == CM_DRBG_ST_BUSY);
      event_q[CM_DRBG_S_RSP_NOT_INST] <= drsp_stat_valid &&
          (drsp_stat_status == CM_DRBG_ST_NOT_INST);
      event_q[CM_DRBG_S_RSP_NO_ENTROPY] <= drsp_stat_valid &&
          (drsp_stat_status == CM_DRBG_ST_NO_ENTROPY);
      event_q[CM_DRBG_S_RSP_ABORTED] <= drsp_stat_valid && (drsp_stat_status == CM_DRBG_ST_ABORTED);
      event_q[CM_DRBG_S_RSP_FAILED] <= drsp_stat_valid && (drsp_stat_status == CM_DRBG_ST_FAILED);
      event_q[CM_DRBG_S_RSP_BAD] <= drsp_stat_valid && (drsp_stat_status == CM_DRBG_ST_BAD);
      event_q[CM_DRBG_S_BLOCKS] <= drsp_stat_block;
      event_q[CM_DRBG_S_SEEDS_USED] <= dseed_stat_used;
      event_q[CM_DRBG_S_SEED_FAILS] <= dseed_stat_fail;
      event_q[CM_DRBG_S_SEED_LATE] <= dseed_stat_late;
      event_q[CM_DRBG_S_ECC_SINGLE] <= dstate_stat_single;
      event_q[CM_DRBG_S_ECC_DOUBLE] <= dstate_stat_double;
      event_q[CM_DRBG_S_DROPPED] <= beat_dropped;
      flr_done_q <= flr_done;
      flr_rise_q <= flr_done & ~flr_done_q;
      flr_sum_q <= flr_sum;
    end
  end

  // STATISTICS
  reg [31:0] stat_q[0:NSTATS-1];

  genvar s;
  generate
    for (s = 0; s < NSTATS; s = s + 1) begin : g_stat
      wire [31:0] step;

      if (s == CM_DRBG_S_FLRS) begin : g_sum
        assign step = {{(32 - FLR_SUM_W) {1'b0}}, flr_sum_q};
      end else begin : g_one
        assign step = {31'd0, event_q[s]};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stat_q[s] <= 32'd0;
        end else begin
          stat_q[s] <= stat_q[s] + step;
        end
      end
    end
  endgenerate

  // READ DATA
  wire [  5:0] inst_index = word[5:0];
  wire [127:0] state_ext = {{(128 - 2 * CM_DRBG_NINST) {1'b0}}, dseq_inst_state};
  wire [127:0] held_ext = {{(128 - 2 * CM_DRBG_NINST) {1'b0}}, held};
  reg  [ 31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    // A rerun written in the cycle before already reads as busy
    if (word == W_STATUS) begin
      read_value[2:0] = {engine_idle, dkat_fail, dkat_busy || (kat_run_q && engine_idle)};
    end
    if (word == W_INTERVAL_LO) begin
      read_value = interval_lo_q;
    end
    if (word == W_INTERVAL_HI) begin
      read_value[CM_DRBG_CTR_W-33:0] = interval_q[CM_DRBG_CTR_W-1:32];
    end
    if (word == W_SEED_TIMEOUT) begin
      read_value[CM_DRBG_TIMEOUT_W-1:0] = timeout_q;
    end
    if (word[7:4] == STATS_PAGE) begin
      read_value = stat_q[word[3:0]];
    end
    if (word[7:6] == INST_PAGE && inst_index <= LAST_INST) begin
      read_value[3:0] = {held_ext[2*inst_index+:2], state_ext[2*inst_index+:2]};
    end
  end

  reg rvalid_q;
  reg [31:0] rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rdata_q  <= 32'd0;
    end else begin
      rvalid_q <= read;
      if (read) begin
        rdata_q <= read_value;
      end
    end
  end

  assign reg_ready  = ready_q;
  assign reg_rvalid = rvalid_q;
  assign reg_rdata  = rdata_q;

endmodule
