// Pass loader: picks a waiting pass, reads its state, string and seed, and fills the shadow context of its lane.
`include "cm_drbg_widths.vh"

module cm_dseq_load (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`CM_DRBG_NFUNC-1:0] flr_req,

    // TABLES
    input  wire [                  `CM_DRBG_NINST-1:0] wait_u,
    input  wire [                  `CM_DRBG_NINST-1:0] wait_o,
    input  wire [  `CM_DRBG_NINST*`CM_DSEQ_KIND_W-1:0] kind_flat,
    input  wire [`CM_DRBG_NINST*`CM_DRBG_STATUS_W-1:0] status_flat,
    input  wire [   `CM_DRBG_NINST*`CM_DRBG_TAG_W-1:0] tag_flat,
    input  wire [ `CM_DRBG_NINST*`CM_DRBG_COUNT_W-1:0] count_flat,
    input  wire [                  `CM_DRBG_NINST-1:0] str_flat,
    input  wire [  `CM_DRBG_NINST*`CM_DRBG_SLOT_W-1:0] slot_flat,
    input  wire [   `CM_DRBG_NINST*`CM_DRBG_BUF_W-1:0] buf_flat,
    output wire                                        load_pick_valid,
    output wire [                 `CM_DRBG_INST_W-1:0] load_pick_instance,
    output wire                                        load_end_valid,
    output wire [                 `CM_DRBG_INST_W-1:0] load_end_instance,
    output wire                                        load_end_double,

    // STATE STORE
    output wire                        dseq_dstate_rd_valid,
    input  wire                        dstate_dseq_rd_ready,
    output wire [ `CM_DRBG_INST_W-1:0] dseq_dstate_rd_row,
    input  wire                        dstate_dseq_rd_valid,
    input  wire [  `CM_DRBG_KEY_W-1:0] dstate_dseq_rd_key,
    input  wire [`CM_DRBG_BLOCK_W-1:0] dstate_dseq_rd_v,
    input  wire                        dstate_dseq_rd_double,

    // STRINGS
    output wire                        dseq_dcmd_str_valid,
    output wire [ `CM_DRBG_SLOT_W-1:0] dseq_dcmd_str_slot,
    output wire [                 1:0] dseq_dcmd_str_beat,
    input  wire [`CM_DRBG_BLOCK_W-1:0] dcmd_dseq_str_data,

    // SEEDS
    output wire [ `CM_DRBG_BUF_W-1:0] dseq_dseed_sel,
    input  wire [`CM_DRBG_SEED_W-1:0] dseed_dseq_seed,
    output reg                        dseq_dseed_rel_valid,
    output reg  [ `CM_DRBG_BUF_W-1:0] dseq_dseed_rel_buf,

    // ERRORS
    output reg                       dseq_err_valid,
    output reg [`CM_DRBG_INST_W-1:0] dseq_err_instance,

    // SHADOW CONTEXTS, LANE U
    input  wire                        take_u,
    output reg                         sh_u_valid,
    output reg  [ `CM_DRBG_INST_W-1:0] sh_u_instance,
    output reg  [ `CM_DSEQ_KIND_W-1:0] sh_u_kind,
    output reg  [  `CM_DRBG_TAG_W-1:0] sh_u_tag,
    output reg  [  `CM_DRBG_KEY_W-1:0] sh_u_key,
    output reg  [`CM_DRBG_BLOCK_W-1:0] sh_u_v,
    output reg  [ `CM_DRBG_SEED_W-1:0] sh_u_data,

    // SHADOW CONTEXTS, LANE O
    input  wire                         take_o,
    output reg                          sh_o_valid,
    output reg  [  `CM_DRBG_INST_W-1:0] sh_o_instance,
    output reg  [  `CM_DSEQ_KIND_W-1:0] sh_o_kind,
    output reg  [   `CM_DRBG_TAG_W-1:0] sh_o_tag,
    output reg  [ `CM_DRBG_COUNT_W-1:0] sh_o_count,
    output reg  [`CM_DRBG_STATUS_W-1:0] sh_o_status,
    output reg  [   `CM_DRBG_KEY_W-1:0] sh_o_key,
    output reg  [ `CM_DRBG_BLOCK_W-1:0] sh_o_v,
    output reg  [  `CM_DRBG_SEED_W-1:0] sh_o_data,

    output wire busy
);

  // The shared include holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = CM_DRBG_NINST;
  localparam LANE_U = 1'b0;
  localparam LANE_O = 1'b1;
  localparam BW = CM_DRBG_BLOCK_W;

  wire [N-1:0] flr = {1'b0, flr_req};

  // LOAD IN PROGRESS
  reg busy_q;
  reg lane_q;
  reg [CM_DRBG_INST_W-1:0] inst_q;
  reg need_state_q;
  reg need_str_q;
  reg seeded_q;
  reg [CM_DRBG_SLOT_W-1:0] slot_q;
  reg [CM_DRBG_BUF_W-1:0] buf_q;
  reg first_q;  // first cycle after the pick
  reg kill_q;  // FLR of the instance seen, end without effect
  reg rd_sent_q;
  reg state_done_q;
  reg str_done_q;
  reg double_q;
  reg [1:0] beat_q;  // next string beat to read
  reg ret_q;  // string beat returns this cycle
  reg [1:0] ret_beat_q;

  // COMPLETION
  wire rd_taken = dseq_dstate_rd_valid && dstate_dseq_rd_ready;
  wire state_now = dstate_dseq_rd_valid;
  wire str_now = need_str_q ? (ret_q && ret_beat_q == 2'd2) : first_q;
  wire finish = busy_q && (!need_state_q || state_done_q || state_now) && (str_done_q || str_now);
  wire finish_flr = flr[inst_q];
  wire finish_double = double_q || (state_now && dstate_dseq_rd_double);
  wire finish_live = finish && !kill_q && !finish_flr;

  // PICK
  // Each lane has its own round robin, and the lanes take turns when both
  // have a free shadow and a waiting pass.
  reg [N-1:0] above_u_q;
  reg [N-1:0] above_o_q;
  reg turn_o_q;
  wire free = !busy_q || finish;
  wire room_u = !sh_u_valid && !(busy_q && lane_q == LANE_U);
  wire room_o = !sh_o_valid && !(busy_q && lane_q == LANE_O);
  wire [N-1:0] cand_u = wait_u & ~flr;
  wire [N-1:0] cand_o = wait_o & ~flr;
  wire can_u = free && room_u && (|cand_u);
  wire can_o = free && room_o && (|cand_o);
  wire pick_o = can_o && (!can_u || turn_o_q);
  wire pick = can_u || can_o;

  wire [N-1:0] cand_u_above = cand_u & above_u_q;
  wire [N-1:0] cand_o_above = cand_o & above_o_q;
  wire [N-1:0] pool_u = (|cand_u_above) ? cand_u_above : cand_u;
  wire [N-1:0] pool_o = (|cand_o_above) ? cand_o_above : cand_o;
  wire [N-1:0] grant_u = pool_u & ~(pool_u - 1'b1);
  wire [N-1:0] grant_o = pool_o & ~(pool_o - 1'b1);
  wire [N-1:0] grant = pick_o ? grant_o : grant_u;
  reg [CM_DRBG_INST_W-1:0] grant_index;
  integer i;

  always @(*) begin
    grant_index = {CM_DRBG_INST_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_index = grant_index | i[CM_DRBG_INST_W-1:0];
      end
    end
  end

  wire [CM_DSEQ_KIND_W-1:0] pick_kind = kind_flat[grant_index*CM_DSEQ_KIND_W+:CM_DSEQ_KIND_W];
  wire pick_seeded = pick_kind == CM_DSEQ_PK_INST || pick_kind == CM_DSEQ_PK_RESEED ||
                     pick_kind == CM_DSEQ_PK_GRESEED;
  wire pick_state = pick_kind != CM_DSEQ_PK_INST && pick_kind != CM_DSEQ_PK_STATUS;
  wire pick_str = str_flat[grant_index] && pick_kind != CM_DSEQ_PK_STATUS;

  assign load_pick_valid    = pick;
  assign load_pick_instance = grant_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_u_q    <= {N{1'b0}};
      above_o_q    <= {N{1'b0}};
      turn_o_q     <= 1'b0;
      busy_q       <= 1'b0;
      lane_q       <= LANE_U;
      inst_q       <= {CM_DRBG_INST_W{1'b0}};
      need_state_q <= 1'b0;
      need_str_q   <= 1'b0;
      seeded_q     <= 1'b0;
      slot_q       <= {CM_DRBG_SLOT_W{1'b0}};
      buf_q        <= {CM_DRBG_BUF_W{1'b0}};
      first_q      <= 1'b0;
      kill_q       <= 1'b0;
      rd_sent_q    <= 1'b0;
      state_done_q <= 1'b0;
      str_done_q   <= 1'b0;
      double_q     <= 1'b0;
      beat_q       <= 2'd0;
      ret_q        <= 1'b0;
      ret_beat_q   <= 2'd0;
    end else begin
      ret_q      <= dseq_dcmd_str_valid;
      ret_beat_q <= beat_q;
      first_q    <= pick;
      if (pick) begin
        if (pick_o) begin
          above_o_q <= ~((grant << 1) - 1'b1);
        end else begin
          above_u_q <= ~((grant << 1) - 1'b1);
        end
        turn_o_q     <= !pick_o;
        busy_q       <= 1'b1;
        lane_q       <= pick_o;
        inst_q       <= grant_index;
        need_state_q <= pick_state;
        need_str_q   <= pick_str;
        seeded_q     <= pick_seeded;
        slot_q       <= slot_flat[grant_index*CM_DRBG_SLOT_W+:CM_DRBG_SLOT_W];
        buf_q        <= buf_flat[grant_index*CM_DRBG_BUF_W+:CM_DRBG_BUF_W];
        kill_q       <= 1'b0;
        rd_sent_q    <= 1'b0;
        state_done_q <= 1'b0;
        str_done_q   <= 1'b0;
        double_q     <= 1'b0;
        beat_q       <= 2'd0;
      end else begin
        if (finish) begin
          busy_q <= 1'b0;
        end
        if (busy_q && finish_flr) begin
          kill_q <= 1'b1;
        end
        if (rd_taken) begin
          rd_sent_q <= 1'b1;
        end
        if (state_now) begin
          state_done_q <= 1'b1;
          double_q     <= dstate_dseq_rd_double;
        end
        if (str_now) begin
          str_done_q <= 1'b1;
        end
        if (dseq_dcmd_str_valid) begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  // STATE AND STRING READS
  // A read stays up until taken even when an FLR has ended the load, and the
  // load ends only when every read has returned.
  assign dseq_dstate_rd_valid = busy_q && need_state_q && !rd_sent_q;
  assign dseq_dstate_rd_row   = inst_q;
  assign dseq_dcmd_str_valid  = busy_q && need_str_q && beat_q != 2'd3;
  assign dseq_dcmd_str_slot   = slot_q;
  assign dseq_dcmd_str_beat   = beat_q;
  assign dseq_dseed_sel       = buf_q;

  // UPDATE DATA
  // The seed is XORed into each string beat as it returns, or taken whole in
  // the first cycle when there is no string.
  wire [CM_DRBG_SEED_W-1:0] seed = seeded_q ? dseed_dseq_seed : {CM_DRBG_SEED_W{1'b0}};
  wire [BW-1:0] seed_beat = ret_beat_q == 2'd0 ? seed[3*BW-1:2*BW] :
                            ret_beat_q == 2'd1 ? seed[2*BW-1:BW] : seed[BW-1:0];
  wire [BW-1:0] str_beat = dcmd_dseq_str_data ^ seed_beat;
  wire take_whole = first_q && !need_str_q;
  wire take_beat = ret_q;

  // SHADOW CONTEXTS
  wire fill_u = lane_q == LANE_U;
  wire fill_o = lane_q == LANE_O;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_u_valid <= 1'b0;
      sh_o_valid <= 1'b0;
    end else begin
      if (finish_live && !finish_double && fill_u) begin
        sh_u_valid <= 1'b1;
      end else if (take_u || flr[sh_u_instance]) begin
        sh_u_valid <= 1'b0;
      end
      if (finish_live && !finish_double && fill_o) begin
        sh_o_valid <= 1'b1;
      end else if (take_o || flr[sh_o_instance]) begin
        sh_o_valid <= 1'b0;
      end
    end
  end

  // Context fields are written only while their shadow is free and reserved
  // by the load, and read only while it is valid.
  always @(posedge clk) begin
    if (pick && !pick_o) begin
      sh_u_instance <= grant_index;
      sh_u_kind     <= pick_kind;
      sh_u_tag      <= tag_flat[grant_index*CM_DRBG_TAG_W+:CM_DRBG_TAG_W];
    end
    if (pick && pick_o) begin
      sh_o_instance <= grant_index;
      sh_o_kind     <= pick_kind;
      sh_o_tag      <= tag_flat[grant_index*CM_DRBG_TAG_W+:CM_DRBG_TAG_W];
      sh_o_count    <= count_flat[grant_index*CM_DRBG_COUNT_W+:CM_DRBG_COUNT_W];
      sh_o_status   <= status_flat[grant_index*CM_DRBG_STATUS_W+:CM_DRBG_STATUS_W];
    end

    // A pass that reads no state starts from a zero key and V. They are
    // written in the cycle after the pick, which is never later than the
    // load's end, to keep the round robin off the enable of 384 flops.
    if (busy_q && first_q && !need_state_q && fill_u) begin
      sh_u_key <= {CM_DRBG_KEY_W{1'b0}};
      sh_u_v   <= {BW{1'b0}};
    end
    if (busy_q && first_q && !need_state_q && fill_o) begin
      sh_o_key <= {CM_DRBG_KEY_W{1'b0}};
      sh_o_v   <= {BW{1'b0}};
    end
    if (busy_q && state_now && fill_u) begin
      sh_u_key <= dstate_dseq_rd_key;
      sh_u_v   <= dstate_dseq_rd_v;
    end
    if (busy_q && state_now && fill_o) begin
      sh_o_key <= dstate_dseq_rd_key;
      sh_o_v   <= dstate_dseq_rd_v;
    end
    if (busy_q && take_whole && fill_u) begin
      sh_u_data <= seed;
    end
    if (busy_q && take_whole && fill_o) begin
      sh_o_data <= seed;
    end
    if (busy_q && take_beat && fill_u) begin
      case (ret_beat_q)
        2'd0: sh_u_data[3*BW-1:2*BW] <= str_beat;
        2'd1: sh_u_data[2*BW-1:BW] <= str_beat;
        default: sh_u_data[BW-1:0] <= str_beat;
      endcase
    end
    if (busy_q && take_beat && fill_o) begin
      case (ret_beat_q)
        2'd0: sh_o_data[3*BW-1:2*BW] <= str_beat;
        2'd1: sh_o_data[2*BW-1:BW] <= str_beat;
        default: sh_o_data[BW-1:0] <= str_beat;
      endcase
    end
  end

  // END OF A LOAD
  // A double error fails the command and clears its seed. After an FLR the
  // seed buffer is left to the seed unit, which clears it itself.
  assign load_end_valid    = finish_live;
  assign load_end_instance = inst_q;
  assign load_end_double   = finish_double;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dseq_dseed_rel_valid <= 1'b0;
      dseq_dseed_rel_buf   <= {CM_DRBG_BUF_W{1'b0}};
      dseq_err_valid       <= 1'b0;
      dseq_err_instance    <= {CM_DRBG_INST_W{1'b0}};
    end else begin
      dseq_dseed_rel_valid <= finish_live && seeded_q;
      dseq_err_valid       <= finish_live && finish_double;
      if (finish_live) begin
        dseq_dseed_rel_buf <= buf_q;
        dseq_err_instance  <= inst_q;
      end
    end
  end

  assign busy = busy_q;

endmodule
