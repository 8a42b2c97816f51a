// Translation entries with the two-stage lookup, write numbers and replacement.
module cm_atc_look (
    input wire clk,
    input wire rst_n,

    input wire [32:0] ats_en,
    input wire [32:0] ring_on,

    // lookup port
    input  wire        lk_valid,
    output wire        lk_ready,
    input  wire        lk_room,   // the slots can hold another miss
    input  wire [ 1:0] lk_kind,
    input  wire [ 5:0] lk_func,
    input  wire [51:0] lk_page,
    output reg         an_valid,
    output reg         an_hit,
    output reg         an_untr,
    output reg  [51:0] an_addr,
    output reg  [ 7:0] an_seq,
    output wire [ 7:0] seq_next,  // next write number to give

    // stage-2 miss, to the request slots
    output wire        miss_valid,
    output wire [ 1:0] miss_kind,
    output wire [ 5:0] miss_func,
    output wire [51:0] miss_page,

    // install
    input  wire        inst_keep,  // install not cleared in its own cycle
    input  wire [ 5:0] inst_func,
    input  wire [51:0] inst_page,
    input  wire [51:0] inst_addr,
    input  wire        inst_untr,
    input  wire        inst_cur,
    input  wire        inst_next,
    output wire        inst_fill,  // installed and kept

    // clears
    input wire        clr_valid,
    input wire [ 5:0] clr_func,
    input wire [51:0] clr_page,
    input wire [51:0] clr_mask,
    input wire [32:0] func_clr
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = CM_ATC_ENTRIES;
  localparam PW = CM_PAGE_W;
  localparam SW = CM_WSEQ_W;

  localparam [1:0] KIND_FINAL = 2'd1;
  localparam [1:0] KIND_PREFETCH = 2'd2;

  // ENTRIES
  reg [        N-1:0] valid_q;
  reg [        N-1:0] cur_q;  // current page of its function's ring
  reg [        N-1:0] next_q;  // next page of its function's ring
  reg [        N-1:0] untr_q;
  reg [CM_FUNC_W-1:0] func_q                                        [0:N-1];
  reg [       PW-1:0] page_q                                        [0:N-1];
  reg [       PW-1:0] addr_q                                        [0:N-1];

  reg                 ready_q;
  reg [       SW-1:0] seq_q;

  assign lk_ready = ready_q && lk_room;
  assign seq_next = seq_q;

  // CLEAR VECTOR
  // An invalidation clears the entries of its function inside its range,
  // and ATS enable falling or FLR clears every entry of the function.
  reg     [N-1:0] clear_vec;
  integer         i;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      clear_vec[i] = valid_q[i] && (func_clr[func_q[i]] ||
          (clr_valid && (func_q[i] == clr_func) && (((page_q[i] ^ clr_page) & ~clr_mask) == {PW{1'b0}})));
    end
  end

  // INSTALL
  reg [N-1:0] victim_q;  // one-hot
  reg [N-1:0] rr_q;  // round-robin start and every entry above it

  reg victim_is_free_q;

  wire [N-1:0] inst_vec = inst_keep ? victim_q : {N{1'b0}};

  assign inst_fill = inst_keep;

  // STAGE 1: COMPARE
  wire         lk_take = lk_valid && lk_ready;
  reg  [N-1:0] match;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      match[i] = valid_q[i] && (func_q[i] == lk_func) && (page_q[i] == lk_page);
    end
  end

  wire fwd_now = inst_keep && (inst_func == lk_func) && (inst_page == lk_page);

  reg s1_valid_q;
  reg [1:0] s1_kind_q;
  reg [5:0] s1_func_q;
  reg [PW-1:0] s1_page_q;
  reg [N-1:0] s1_hit_q;
  reg s1_fwd_q;
  reg [N-1:0] s1_fwd_vec_q;
  reg [PW-1:0] s1_fwd_addr_q;
  reg s1_fwd_untr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_kind_q    <= 2'd0;
      s1_func_q    <= 6'd0;
      s1_hit_q     <= {N{1'b0}};
      s1_fwd_q     <= 1'b0;
      s1_fwd_vec_q <= {N{1'b0}};
    end else begin
      s1_valid_q <= lk_take;
      if (lk_take) begin
        s1_kind_q    <= lk_kind;
        s1_func_q    <= lk_func;
        s1_hit_q     <= ats_en[lk_func] ? (match & ~clear_vec & ~inst_vec) : {N{1'b0}};
        s1_fwd_q     <= ats_en[lk_func] && fwd_now;
        s1_fwd_vec_q <= victim_q;
      end
    end
  end

  always @(posedge clk) begin
    if (lk_take) begin
      s1_page_q     <= lk_page;
      s1_fwd_addr_q <= inst_addr;
      s1_fwd_untr_q <= inst_untr;
    end
  end

  // STAGE 2: SELECT AND ANSWER
  reg [PW-1:0] sel_addr;
  reg sel_untr;

  always @(*) begin
    sel_addr = s1_fwd_q ? s1_fwd_addr_q : {PW{1'b0}};
    sel_untr = s1_fwd_q && s1_fwd_untr_q;
    for (i = 0; i < N; i = i + 1) begin
      sel_addr = sel_addr | ({PW{s1_hit_q[i]}} & addr_q[i]);
      sel_untr = sel_untr | (s1_hit_q[i] & untr_q[i]);
    end
  end

  wire s2_hit = s1_valid_q && (s1_fwd_q || (|s1_hit_q));
  wire s2_final = s1_kind_q == KIND_FINAL;
  wire s2_number = s2_hit && s2_final;
  wire [N-1:0] s2_vec = s1_hit_q | (s1_fwd_q ? s1_fwd_vec_q : {N{1'b0}});
  wire s2_cur = s2_hit && (s1_kind_q != KIND_PREFETCH);
  wire s2_next = s2_hit && (s1_kind_q == KIND_PREFETCH);

  assign miss_valid = s1_valid_q && !s2_hit;
  assign miss_kind  = s1_kind_q;
  assign miss_func  = s1_func_q;
  assign miss_page  = s1_page_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= 1'b0;
      seq_q    <= {SW{1'b0}};
      an_valid <= 1'b0;
      an_hit   <= 1'b0;
      an_untr  <= 1'b0;
      an_addr  <= {PW{1'b0}};
      an_seq   <= {SW{1'b0}};
    end else begin
      ready_q  <= 1'b1;
      an_valid <= s1_valid_q;
      an_hit   <= s2_hit;
      an_untr  <= s2_hit && sel_untr;
      an_addr  <= s2_hit ? sel_addr : {PW{1'b0}};
      an_seq   <= s2_number ? seq_q : {SW{1'b0}};
      if (s2_number) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // RING PAGES
  // A probe or final hit makes the entry its ring's current page and a
  // prefetch makes it the next page. An install carries the kind of the
  // lookups that asked for it.
  reg [N-1:0] same_s2;
  reg [N-1:0] same_inst;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      same_s2[i]   = func_q[i] == s1_func_q;
      same_inst[i] = func_q[i] == inst_func;
    end
  end

  wire inst_cur_set = inst_keep && inst_cur;
  wire inst_next_set = inst_keep && inst_next;
  wire [N-1:0] cur_set = (s2_cur ? s2_vec : {N{1'b0}}) | (inst_cur ? inst_vec : {N{1'b0}});
  wire [N-1:0] cur_drop = (s2_cur ? same_s2 : {N{1'b0}})
      | (inst_cur_set ? same_inst : {N{1'b0}}) | inst_vec | clear_vec;
  wire [N-1:0] next_set = (s2_next ? s2_vec : {N{1'b0}}) | (inst_next ? inst_vec : {N{1'b0}});
  wire [N-1:0] next_drop = (s2_next ? same_s2 : {N{1'b0}})
      | (inst_next_set ? same_inst : {N{1'b0}}) | inst_vec | clear_vec;

  // Bits with a set bit of x somewhere below them, as a prefix OR in six
  // levels, so no 64-bit carry chain picks the victim.
  function [N-1:0] below_any;
    input [N-1:0] x;
    reg [N-1:0] acc;
    integer step;
    begin
      acc = x << 1;
      for (step = 1; step < N; step = step * 2) begin
        acc = acc | (acc << step);
      end
      below_any = acc;
    end
  endfunction

  // REPLACEMENT
  // Protection is registered, so it lags the ring and page bits by a cycle.
  reg [N-1:0] keep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        keep_q[i] <= (cur_q[i] | next_q[i]) & ring_on[func_q[i]];
      end
    end
  end

  // A free entry is taken first. Otherwise the round robin starts at rr_q
  // and skips the current and next pages of rings that are on. Those pages
  // fill the cache only with every ring on two pages of its own and the
  // installing ring on none, and then any entry is replaced.
  //
  // The victim is chosen a cycle ahead from flops only. Installs come from
  // completions with data, which take two beats, so no install can use a
  // choice made before the previous install landed.
  //
  // The round robin only matters with every entry valid, so the candidates
  // are ~keep_q or, with every entry kept, all entries. All four first-bit
  // searches run side by side and the reductions only pick among them.
  wire [N-1:0] free_vec = ~valid_q;
  wire [N-1:0] open_vec = ~keep_q;
  wire [N-1:0] open_high = open_vec & rr_q;
  wire [N-1:0] free_first = free_vec & ~below_any(free_vec);
  wire [N-1:0] open_high_first = open_high & ~below_any(open_high);
  wire [N-1:0] open_first = open_vec & ~below_any(open_vec);
  wire [N-1:0] rr_first = rr_q & ~below_any(rr_q);
  wire [N-1:0] open_pick = (|open_high) ? open_high_first : open_first;
  wire [N-1:0] full_pick = (|rr_q) ? rr_first : {{(N - 1) {1'b0}}, 1'b1};
  wire [N-1:0] cand_first = (|open_vec) ? open_pick : full_pick;
  wire use_rr = inst_keep && !victim_is_free_q;

  // CONTROL FLOPS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q          <= {N{1'b0}};
      cur_q            <= {N{1'b0}};
      next_q           <= {N{1'b0}};
      victim_q         <= {{(N - 1) {1'b0}}, 1'b1};
      victim_is_free_q <= 1'b1;
      rr_q             <= {N{1'b1}};
    end else begin
      valid_q          <= (valid_q & ~clear_vec) | inst_vec;
      cur_q            <= cur_set | (cur_q & ~cur_drop);
      next_q           <= next_set | (next_q & ~next_drop);
      victim_q         <= (|free_vec) ? free_first : cand_first;
      victim_is_free_q <= |free_vec;
      if (use_rr) begin
        rr_q <= victim_q[N-1] ? {N{1'b1}} : below_any(victim_q);
      end
    end
  end

  // ENTRY FIELDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      untr_q <= {N{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        func_q[i] <= {CM_FUNC_W{1'b0}};
      end
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if (inst_vec[i]) begin
          func_q[i] <= inst_func;
          untr_q[i] <= inst_untr;
        end
      end
    end
  end

  // Page and address carry no reset; valid_q guards every use of them.
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (inst_vec[i]) begin
        page_q[i] <= inst_page;
        addr_q[i] <= inst_addr;
      end
    end
  end

endmodule
