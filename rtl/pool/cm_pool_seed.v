// Seed port: one held request per function, seed takes of 16 words and the answers.
`include "cm_widths.vh"

module cm_pool_seed (
    input wire clk,
    input wire rst_n,

    // SEED PORT
    input  wire                     seed_req_valid,
    output reg                      seed_req_ready,
    input  wire [   `CM_FUNC_W-1:0] seed_req_instance,
    input  wire                     seed_req_gen,
    output reg                      seed_rsp_valid,
    input  wire                     seed_rsp_ready,
    output reg  [   `CM_FUNC_W-1:0] seed_rsp_instance,
    output reg                      seed_rsp_gen,
    output reg  [   `CM_BEAT_W-1:0] seed_rsp_data,
    output reg                      seed_rsp_last,
    output reg  [`CM_SEED_ST_W-1:0] seed_rsp_status,

    // STATUS IN
    input wire [`CM_NSRC*`CM_SRC_ST_W-1:0] sfe_src_state,
    input wire [            `CM_NFUNC-1:0] ctl_func_ok,
    input wire [            `CM_NFUNC-1:0] flr_busy,
    input wire [            `CM_NFUNC-1:0] zeroizing,
    input wire [            `CM_NFUNC-1:0] hrt_pool_claim,
    input wire [`CM_NFUNC*`CM_LEVEL_W-1:0] level,

    // TAKE STAGE
    output reg                   seed_take_valid,
    input  wire                  seed_take_ready,
    output reg  [`CM_FUNC_W-1:0] seed_take_func,
    input  wire                  seed_gnt_valid,
    input  wire                  seed_gnt_ok,
    output reg  [ `CM_NFUNC-1:0] seed_wait,
    output wire [ `CM_NFUNC-1:0] seed_active,

    // WORDS OF THE TAKE
    input wire                  seed_word_valid,
    input wire [`CM_WORD_W-1:0] seed_word_data,
    input wire                  seed_word_bad,

    // STATISTICS
    output reg                  seed_stat_valid,
    output reg [`CM_FUNC_W-1:0] seed_stat_func
);

  // The include file is shared by every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SEED_W = CM_SEED_WORDS * CM_WORD_W;
  localparam BEAT_W = `CM_BEAT_W;
  localparam COUNT_W = 4;
  localparam [CM_SEED_AGE_W-1:0] AGE_LAST = CM_SEED_DEADLINE - 2;
  localparam [COUNT_W-1:0] WORD_LAST = CM_SEED_TAKE_WORDS[COUNT_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] SEED_LAST = CM_SEED_WORDS[COUNT_W-1:0] - 1'b1;

  localparam [2:0] SV_IDLE = 3'd0;
  localparam [2:0] SV_TAKE = 3'd1;
  localparam [2:0] SV_GRANT = 3'd2;
  localparam [2:0] SV_WORDS = 3'd3;
  localparam [2:0] SV_ANSWER = 3'd4;
  localparam [2:0] SV_SEND = 3'd5;

  // PER-FUNCTION STATE
  reg     [     CM_NFUNC-1:0] held_q;  // request held until its answer is taken
  reg     [     CM_NFUNC-1:0] gen_q;
  reg     [CM_SEED_AGE_W-1:0] age_q                                                  [0:CM_NFUNC-1];
  reg     [     CM_NFUNC-1:0] answer_q;  // EMPTY at the deadline or RESET owed
  reg     [     CM_NFUNC-1:0] answer_reset_q;
  reg     [     CM_NFUNC-1:0] wanted_q;
  reg     [     CM_NFUNC-1:0] ready_q;  // 16 words and nothing blocking a take
  reg                         healthy_q;

  // INTAKE
  reg                         in_valid_q;
  reg                         in_judged_q;
  reg     [    CM_FUNC_W-1:0] in_func_q;
  reg                         in_gen_q;
  reg     [ CM_SEED_ST_W-1:0] in_status_q;
  reg                         out_refusal_q;  // refusal from the intake on the port

  // SERVICE, ONE SEED AT A TIME
  reg     [              2:0] serve_state_q;
  reg     [    CM_FUNC_W-1:0] serve_func_q;
  reg     [      COUNT_W-1:0] word_count_q;
  reg                         word_bad_q;
  reg     [       SEED_W-1:0] seed_q;  // word 0 in the top bits
  reg     [     CM_NFUNC-1:0] upper_q;  // functions at or above the rotation pointer
  reg     [              1:0] beats_left_q;
  reg                         out_serve_q;

  // HEALTH
  integer                     s;
  reg                         any_healthy;

  always @(*) begin
    any_healthy = 1'b0;
    for (s = 0; s < CM_NSRC; s = s + 1) begin
      if (sfe_src_state[s*CM_SRC_ST_W+:CM_SRC_ST_W] == CM_SRC_HEALTHY) begin
        any_healthy = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      healthy_q <= 1'b0;
    end else begin
      healthy_q <= any_healthy;
    end
  end

  // JUDGE
  wire                    in_func_known = (in_func_q < CM_NFUNC);
  wire    [CM_FUNC_W-1:0] in_index = in_func_known ? in_func_q : {CM_FUNC_W{1'b0}};
  wire                    judge = in_valid_q && !in_judged_q;
  wire                    refuse_reset = !in_func_known || !ctl_func_ok[in_index];
  wire                    refuse_empty = held_q[in_index];
  wire                    refuse_health = !healthy_q;
  wire                    refuse = refuse_reset || refuse_empty || refuse_health;
  wire                    hold = judge && !refuse;

  // ANSWER PICK
  wire                    port_free = !seed_rsp_valid || (seed_rsp_ready && seed_rsp_last);
  wire                    serve_ready = (serve_state_q == SV_ANSWER);
  wire                    in_ready = in_valid_q && in_judged_q;
  wire                    owed_any = (answer_q != {CM_NFUNC{1'b0}});
  wire                    load_serve = port_free && serve_ready;
  wire                    load_in = port_free && !serve_ready && in_ready;
  wire                    load_owed = port_free && !serve_ready && !in_ready && owed_any;
  wire                    beat_taken = seed_rsp_valid && seed_rsp_ready;

  integer                 o;
  reg     [CM_FUNC_W-1:0] owed_func;

  always @(*) begin
    owed_func = {CM_FUNC_W{1'b0}};
    for (o = CM_NFUNC - 1; o >= 0; o = o - 1) begin
      if (answer_q[o]) begin
        owed_func = o[CM_FUNC_W-1:0];
      end
    end
  end

  // INTAKE REGISTER
  // A request is judged in the cycle after it is taken. A refusal keeps the
  // intake closed until the port has taken its beat. Freeing it at the load
  // would let a third request of the function in while the port stalls.
  wire refusal_sent = out_refusal_q && beat_taken;
  wire in_free_next = (judge && !refuse) || refusal_sent || (!in_valid_q && !out_refusal_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_req_ready <= 1'b0;
      in_valid_q     <= 1'b0;
      in_judged_q    <= 1'b0;
      in_func_q      <= {CM_FUNC_W{1'b0}};
      in_gen_q       <= 1'b0;
      in_status_q    <= CM_SEED_OK;
    end else begin
      if (seed_req_valid && seed_req_ready) begin
        in_valid_q  <= 1'b1;
        in_judged_q <= 1'b0;
        in_func_q   <= seed_req_instance;
        in_gen_q    <= seed_req_gen;
      end else if (judge) begin
        in_valid_q  <= refuse;
        in_judged_q <= 1'b1;
        if (refuse_reset) begin
          in_status_q <= CM_SEED_RESET;
        end else if (refuse_empty) begin
          in_status_q <= CM_SEED_EMPTY;
        end else begin
          in_status_q <= CM_SEED_UNHEALTHY;
        end
      end else if (load_in) begin
        in_valid_q <= 1'b0;
      end
      seed_req_ready <= in_free_next && !(seed_req_valid && seed_req_ready);
    end
  end

  // SERVICE PICK
  // A request that is being answered RESET or EMPTY in this cycle is not
  // picked, or it could also be granted a seed.
  reg     [CM_FUNC_W-1:0] upper_first;
  reg     [CM_FUNC_W-1:0] any_first;
  reg                     upper_found;
  reg     [ CM_NFUNC-1:0] closing;
  integer                 i;

  always @(*) begin
    for (i = 0; i < CM_NFUNC; i = i + 1) begin
      closing[i] = flr_busy[i] || (age_q[i] == AGE_LAST);
    end
  end

  wire [CM_NFUNC-1:0] candidates = seed_wait & ready_q & ~closing;
  wire [CM_NFUNC-1:0] upper_candidates = candidates & upper_q;
  integer c;

  always @(*) begin
    upper_first = {CM_FUNC_W{1'b0}};
    any_first   = {CM_FUNC_W{1'b0}};
    upper_found = 1'b0;
    for (c = CM_NFUNC - 1; c >= 0; c = c - 1) begin
      if (upper_candidates[c]) begin
        upper_first = c[CM_FUNC_W-1:0];
        upper_found = 1'b1;
      end
      if (candidates[c]) begin
        any_first = c[CM_FUNC_W-1:0];
      end
    end
  end

  wire [CM_FUNC_W-1:0] pick = upper_found ? upper_first : any_first;
  wire start = (serve_state_q == SV_IDLE) && (candidates != {CM_NFUNC{1'b0}});
  wire granted = (serve_state_q == SV_GRANT) && seed_gnt_valid && seed_gnt_ok;
  wire last_word = (serve_state_q == SV_WORDS) && seed_word_valid && (word_count_q == WORD_LAST);
  wire serve_sent = (serve_state_q == SV_SEND) && out_serve_q && beat_taken && seed_rsp_last;
  wire in_take = (serve_state_q == SV_TAKE) || (serve_state_q == SV_GRANT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_state_q   <= SV_IDLE;
      serve_func_q    <= {CM_FUNC_W{1'b0}};
      seed_take_valid <= 1'b0;
      seed_take_func  <= {CM_FUNC_W{1'b0}};
      upper_q         <= {CM_NFUNC{1'b1}};
      word_count_q    <= {COUNT_W{1'b0}};
      word_bad_q      <= 1'b0;
    end else begin
      case (serve_state_q)
        SV_IDLE: begin
          if (start) begin
            serve_func_q    <= pick;
            seed_take_valid <= 1'b1;
            seed_take_func  <= pick;
            upper_q         <= ~(({{(CM_NFUNC - 1) {1'b0}}, 1'b1} << (pick + 1'b1)) - 1'b1);
            serve_state_q   <= SV_TAKE;
          end
        end
        SV_TAKE: begin
          if (seed_take_ready) begin
            seed_take_valid <= 1'b0;
            serve_state_q   <= SV_GRANT;
          end
        end
        SV_GRANT: begin
          if (seed_gnt_valid) begin
            word_count_q  <= {COUNT_W{1'b0}};
            word_bad_q    <= 1'b0;
            serve_state_q <= seed_gnt_ok ? SV_WORDS : SV_IDLE;
          end
        end
        SV_WORDS: begin
          if (seed_word_valid) begin
            word_count_q <= word_count_q + 1'b1;
            word_bad_q   <= word_bad_q || seed_word_bad;
          end
          if (last_word) begin
            serve_state_q <= SV_ANSWER;
          end
        end
        SV_ANSWER: begin
          if (load_serve) begin
            serve_state_q <= SV_SEND;
          end
        end
        default: begin
          if (serve_sent) begin
            serve_state_q <= SV_IDLE;
          end
        end
      endcase
    end
  end

  // PER-FUNCTION REQUESTS
  genvar f;
  generate
    for (f = 0; f < CM_NFUNC; f = f + 1) begin : g_func
      wire hold_f = hold && (in_func_q == f);
      wire serving_f = (serve_func_q == f);
      wire granted_f = granted && serving_f;
      wire free_f = seed_wait[f] && !(in_take && serving_f);
      wire flr_f = free_f && flr_busy[f];
      wire expire_f = free_f && !flr_busy[f] && (age_q[f] == AGE_LAST);
      wire answered_f = beat_taken && seed_rsp_last && !out_refusal_q && (seed_rsp_instance == f);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[f]         <= 1'b0;
          gen_q[f]          <= 1'b0;
          seed_wait[f]      <= 1'b0;
          age_q[f]          <= {CM_SEED_AGE_W{1'b0}};
          answer_q[f]       <= 1'b0;
          answer_reset_q[f] <= 1'b0;
        end else begin
          if (hold_f) begin
            held_q[f] <= 1'b1;
            gen_q[f]  <= in_gen_q;
          end else if (answered_f) begin
            held_q[f] <= 1'b0;
          end

          if (hold_f) begin
            seed_wait[f] <= 1'b1;
          end else if (granted_f || flr_f || expire_f) begin
            seed_wait[f] <= 1'b0;
          end

          if (hold_f) begin
            age_q[f] <= {CM_SEED_AGE_W{1'b0}};
          end else if (seed_wait[f] && age_q[f] != AGE_LAST) begin
            age_q[f] <= age_q[f] + 1'b1;
          end

          if (flr_f || expire_f) begin
            answer_q[f]       <= 1'b1;
            answer_reset_q[f] <= flr_f;
          end else if (load_owed && owed_func == f) begin
            answer_q[f] <= 1'b0;
          end
        end
      end

      // Kept until the pool can give a whole seed, so that refill goes on
      // coming to a function whose request ran out of time.
      wire [CM_LEVEL_W-1:0] level_f = level[f*CM_LEVEL_W+:CM_LEVEL_W];
      wire enough_f = (level_f >= CM_SEED_TAKE_WORDS);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wanted_q[f] <= 1'b0;
          ready_q[f]  <= 1'b0;
        end else begin
          if (flr_busy[f] || zeroizing[f] || enough_f) begin
            wanted_q[f] <= 1'b0;
          end else if (expire_f) begin
            wanted_q[f] <= 1'b1;
          end
          ready_q[f] <= enough_f && !hrt_pool_claim[f] && !zeroizing[f] && !flr_busy[f];
        end
      end
    end
  endgenerate

  assign seed_active = seed_wait | wanted_q;

  // SEED ASSEMBLY
  // Only the first 12 words are kept. The rest of the take is read for its
  // check bits and dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q <= {SEED_W{1'b0}};
    end else if (serve_state_q == SV_WORDS && seed_word_valid && word_count_q <= SEED_LAST) begin
      seed_q <= {seed_q[SEED_W-CM_WORD_W-1:0], seed_word_data};
    end else if (load_serve && word_bad_q) begin
      seed_q <= {SEED_W{1'b0}};
    end else if (load_serve || (beat_taken && !seed_rsp_last)) begin
      seed_q <= {seed_q[SEED_W-BEAT_W-1:0], {BEAT_W{1'b0}}};
    end
  end

  // ANSWER PORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_rsp_valid    <= 1'b0;
      seed_rsp_instance <= {CM_FUNC_W{1'b0}};
      seed_rsp_gen      <= 1'b0;
      seed_rsp_data     <= {BEAT_W{1'b0}};
      seed_rsp_last     <= 1'b0;
      seed_rsp_status   <= CM_SEED_OK;
      beats_left_q      <= 2'd0;
      out_serve_q       <= 1'b0;
      out_refusal_q     <= 1'b0;
      seed_stat_valid   <= 1'b0;
      seed_stat_func    <= {CM_FUNC_W{1'b0}};
    end else begin
      seed_stat_valid <= beat_taken && seed_rsp_last && (seed_rsp_status == CM_SEED_OK);
      seed_stat_func  <= seed_rsp_instance;

      if (load_serve) begin
        seed_rsp_valid    <= 1'b1;
        seed_rsp_instance <= serve_func_q;
        seed_rsp_gen      <= gen_q[serve_func_q];
        seed_rsp_status   <= word_bad_q ? CM_SEED_EMPTY : CM_SEED_OK;
        seed_rsp_data     <= word_bad_q ? {BEAT_W{1'b0}} : seed_q[SEED_W-1-:BEAT_W];
        seed_rsp_last     <= word_bad_q;
        beats_left_q      <= word_bad_q ? 2'd0 : 2'd2;
        out_serve_q       <= 1'b1;
        out_refusal_q     <= 1'b0;
      end else if (load_in) begin
        seed_rsp_valid    <= 1'b1;
        seed_rsp_instance <= in_func_q;
        seed_rsp_gen      <= in_gen_q;
        seed_rsp_status   <= in_status_q;
        seed_rsp_data     <= {BEAT_W{1'b0}};
        seed_rsp_last     <= 1'b1;
        beats_left_q      <= 2'd0;
        out_serve_q       <= 1'b0;
        out_refusal_q     <= 1'b1;
      end else if (load_owed) begin
        seed_rsp_valid    <= 1'b1;
        seed_rsp_instance <= owed_func;
        seed_rsp_gen      <= gen_q[owed_func];
        seed_rsp_status   <= answer_reset_q[owed_func] ? CM_SEED_RESET : CM_SEED_EMPTY;
        seed_rsp_data     <= {BEAT_W{1'b0}};
        seed_rsp_last     <= 1'b1;
        beats_left_q      <= 2'd0;
        out_serve_q       <= 1'b0;
        out_refusal_q     <= 1'b0;
      end else if (beat_taken && !seed_rsp_last) begin
        seed_rsp_data <= seed_q[SEED_W-1-:BEAT_W];
        seed_rsp_last <= (beats_left_q == 2'd1);
        beats_left_q  <= beats_left_q - 1'b1;
      end else if (beat_taken) begin
        seed_rsp_valid <= 1'b0;
        seed_rsp_data  <= {BEAT_W{1'b0}};
        out_serve_q    <= 1'b0;
        out_refusal_q  <= 1'b0;
      end
    end
  end

endmodule
