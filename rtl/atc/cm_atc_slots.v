// Outstanding translation requests: slots, tags, timeouts, faults and completions.
module cm_atc_slots (
    input wire clk,
    input wire rst_n,

    input wire [19:0] timeout,
    input wire [32:0] ats_en,
    input wire [32:0] bus_master_en,
    input wire [32:0] flr_busy,

    // translation completion
    input  wire         cpl_valid,
    input  wire [  5:0] cpl_func,
    input  wire [  9:0] cpl_tag,
    input  wire [  7:0] cpl_hot,
    input  wire [  2:0] cpl_status,
    input  wire         cpl_write,
    input  wire         cpl_untr,
    input  wire [ 51:0] cpl_page,
    input  wire [ 51:0] cpl_mask,
    input  wire [127:0] cpl_hdr,
    output wire         rx_hold,

    // stage-2 miss
    output wire        lk_room,
    input  wire        miss_valid,
    input  wire [ 1:0] miss_kind,
    input  wire [ 5:0] miss_func,
    input  wire [51:0] miss_page,

    // clears
    input wire        clr_valid,
    input wire [ 5:0] clr_func,
    input wire [51:0] clr_page,
    input wire [51:0] clr_mask,
    input wire [32:0] func_clr,

    // install
    output wire        inst_keep,  // installed and not cleared in this cycle
    output wire [ 5:0] inst_func,
    output wire [51:0] inst_page,
    output wire [51:0] inst_addr,
    output wire        inst_untr,
    output wire        inst_cur,
    output wire        inst_next,

    // translation requests to the TX arbiter, and their start or withdrawal
    output reg          req_valid,
    input  wire         req_ready,
    output wire [127:0] req_data,
    input  wire         req_done,
    input  wire         req_sent,
    input  wire [  5:0] req_done_func,
    input  wire [  9:0] req_done_tag,
    output wire         req_dropped,    // a withdrawn request freed its slot

    // ring stop and error report
    output reg         stop_valid,
    output reg [  5:0] stop_func,
    output reg [  2:0] stop_cause,
    output reg [ 51:0] stop_page,
    output reg         err_valid,
    output reg [  5:0] err_func,
    output reg [127:0] err_hdr,

    output wire ev_req,
    output wire ev_fault,
    output wire ev_unexp
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = CM_ATC_SLOTS;
  localparam SLW = CM_ATC_SLOT_W;
  localparam GW = CM_ATC_GEN_W;
  localparam PW = CM_PAGE_W;
  localparam TW = CM_ATC_TIMEOUT_W;
  localparam NF = CM_NFUNC;
  localparam NW = 4;  // misses held for a slot

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_SEND = 2'd1;  // waiting for the TX arbiter
  localparam [1:0] ST_WAIT = 2'd2;  // sent, timer running
  localparam [1:0] ST_QUAR = 2'd3;  // timed out, held for a late completion

  localparam [1:0] FAULT_W = 2'd0;
  localparam [1:0] FAULT_UR = 2'd1;
  localparam [1:0] FAULT_CA = 2'd2;
  localparam [1:0] FAULT_TIMEOUT = 2'd3;

  localparam [1:0] KIND_PREFETCH = 2'd2;

  // SLOT STATE
  reg     [    1:0] st_q                                         [0:NS-1];
  reg     [    5:0] func_q                                       [0:NS-1];
  reg     [ GW-1:0] gen_q                                        [0:NS-1];
  reg     [ PW-1:0] page_q                                       [0:NS-1];
  reg     [ TW-1:0] deadline_q                                   [0:NS-1];
  reg     [ NS-1:0] stale_q;
  reg     [ NS-1:0] due_q;  // deadline passed
  reg     [ NS-1:0] owe_q;  // timed out, its retry not yet sent
  reg     [ NS-1:0] want_cur_q;
  reg     [ NS-1:0] want_next_q;

  // HELD MISSES
  reg     [ NW-1:0] held_valid_q;
  reg     [    5:0] held_func_q                                  [0:NW-1];
  reg     [ PW-1:0] held_page_q                                  [0:NW-1];
  reg     [ NW-1:0] held_cur_q;
  reg     [ NW-1:0] held_next_q;

  reg     [ TW-1:0] now_q;
  reg     [ NF-1:0] fault_q;  // one fault since the last success
  reg     [    1:0] fkind_q                                      [0:NF-1];
  reg     [SLW-1:0] req_slot_q;
  reg     [    5:0] req_func_q;
  reg     [ GW-1:0] req_gen_q;
  reg     [ PW-1:0] req_page_q;

  integer           s;

  // FUNCTIONS ALLOWED TO ASK
  // Registered here for timing. A request picked in the cycle ATS enable
  // falls has already been marked stale by the fall. One picked as bus
  // mastering falls is sent and answered like any other.
  wire    [ NF-1:0] may_ask = ats_en & bus_master_en & ~flr_busy;
  reg     [ NF-1:0] may_ask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      may_ask_q <= {NF{1'b0}};
    end else begin
      may_ask_q <= may_ask;
    end
  end

  // To keep the function decode off the allocation path, each slot and held
  // miss carries the may_ask_q bit of its function in a flop (func_ok_q,
  // held_ask_q). A slot or place written in this cycle loads the bit of its
  // new function.
  reg [NS-1:0] func_ok_q;
  reg [NW-1:0] held_ask_q;
  reg [NS-1:0] slot_ask;
  reg [NW-1:0] held_ask;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      slot_ask[s] = may_ask[func_q[s]];
    end
  end

  // SLOT CLASSES
  reg [NS-1:0] free_vec;
  reg [NS-1:0] wait_vec;
  reg [NS-1:0] send_vec;
  reg [NS-1:0] quar_vec;
  reg [NS-1:0] overlap;
  reg [NS-1:0] same_page;
  reg [NS-1:0] send_ok;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      free_vec[s] = st_q[s] == ST_FREE;
      wait_vec[s] = st_q[s] == ST_WAIT;
      send_vec[s] = st_q[s] == ST_SEND;
      quar_vec[s] = st_q[s] == ST_QUAR;
      overlap[s] = func_clr[func_q[s]] || (clr_valid && (func_q[s] == clr_func)
          && (((page_q[s] ^ clr_page) & ~clr_mask) == {PW{1'b0}}));
      same_page[s] = (((send_vec[s] || wait_vec[s]) && !stale_q[s]) || (quar_vec[s] && owe_q[s]))
          && (func_q[s] == miss_func) && (page_q[s] == miss_page);
      send_ok[s] = send_vec[s] && !stale_q[s] && func_ok_q[s];
    end
  end

  // COMPLETION MATCH
  // A completion inside the quarantine of its timed-out request matches no
  // outstanding request, so it is reported, and it ends the quarantine. A
  // clear in the completion's own cycle marks its request stale only from the
  // next cycle, so the clear is taken as already marked here, and the
  // completion is discarded as it would be a cycle later.
  wire [SLW-1:0] cpl_slot = cpl_tag[SLW-1:0];
  wire [GW-1:0] cpl_gen = cpl_tag[SLW+GW-1:SLW];
  wire cpl_tag_ok = cpl_valid && (cpl_tag[9:SLW+GW] == 2'd0) && (func_q[cpl_slot] == cpl_func)
      && (gen_q[cpl_slot] == cpl_gen);
  wire cpl_live = cpl_tag_ok && (st_q[cpl_slot] == ST_WAIT);
  wire cpl_late = cpl_tag_ok && (st_q[cpl_slot] == ST_QUAR);
  wire cpl_marked = |(cpl_hot & (stale_q | overlap));
  wire cpl_stale = cpl_live && cpl_marked;
  wire cpl_good = cpl_live && !cpl_marked;
  wire cpl_unexp = cpl_valid && !cpl_live;
  wire cpl_success = cpl_good && (cpl_status == CM_CPL_SC) && cpl_write;
  wire cpl_fault = cpl_good && !cpl_success;
  wire [1:0] cpl_kind = (cpl_status == CM_CPL_SC) ? FAULT_W : (cpl_status == CM_CPL_UR) ? FAULT_UR : FAULT_CA;

  // WITHDRAWN REQUESTS
  // The TX arbiter drops a request of a function that lost bus mastering or
  // ATS enable or entered FLR while the request waited. No completion can
  // come for it, so its slot is freed at once and takes no timeout, and the
  // function is pulsed as cleared so that its ring asks again.
  wire [SLW-1:0] done_slot = req_done_tag[SLW-1:0];
  wire done_match = req_done && (req_done_tag[9:SLW+GW] == 2'd0) &&
      (func_q[done_slot] == req_done_func) && (gen_q[done_slot] == req_done_tag[SLW+GW-1:SLW]);
  wire drop_now = done_match && !req_sent && (st_q[done_slot] == ST_WAIT);
  wire [NS-1:0] drop_vec = drop_now ? ({{(NS - 1) {1'b0}}, 1'b1} << done_slot) : {NS{1'b0}};

  assign req_dropped = drop_now;

  // TIMEOUT PICK
  // One timeout is taken per cycle and only in a cycle without a completion,
  // so RX is held while one waits.
  wire [ NS-1:0] due_wait = due_q & wait_vec & ~drop_vec;
  wire [ NS-1:0] to_vec = due_wait & ~(due_wait - 1'b1);
  reg  [SLW-1:0] to_slot;

  always @(*) begin
    to_slot = {SLW{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      if (to_vec[s]) begin
        to_slot = s[SLW-1:0];
      end
    end
  end

  // The hold is a flop loaded from the next state of the slots, to keep the
  // slot decode off the ready output.
  reg hold_q;

  assign rx_hold = hold_q;

  wire to_fire = !cpl_valid && (|due_wait);
  wire to_fault = to_fire && !stale_q[to_slot];

  // slots named by this cycle's completion and timeout
  reg [NS-1:0] cpl_vec;
  reg [NS-1:0] expire_vec;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      cpl_vec[s]    = cpl_valid && cpl_hot[s];
      expire_vec[s] = to_fire && (to_slot == s[SLW-1:0]);
    end
  end

  // FAULTS
  // A completion and a timeout never meet in one cycle, so the fault's
  // function and page are chosen by cpl_valid, ahead of the tag match.
  wire fault_now = cpl_fault || to_fault;
  wire [SLW-1:0] fault_slot = cpl_valid ? cpl_slot : to_slot;
  wire [5:0] fault_func = cpl_valid ? cpl_func : func_q[to_slot];
  wire [1:0] fault_kind = cpl_valid ? cpl_kind : FAULT_TIMEOUT;
  // A completion's retry reads the fault bit of its own function, which keeps
  // the timeout pick and its slot decode off the path into the slot update.
  wire cpl_second = fault_q[cpl_func];
  wire to_second = fault_q[func_q[to_slot]];
  wire fault_second = cpl_valid ? cpl_second : to_second;
  wire retry_cpl = cpl_fault && !cpl_second;
  wire retry_to = to_fault && !to_second;
  wire stop_now = fault_now && fault_second;
  wire [1:0] first_kind = fkind_q[fault_func];
  wire [2:0] stop_cause_now = (first_kind != fault_kind) ? 3'd7 : {1'b1, fault_kind};

  // MISSES
  // A miss merges with a live request, an owed retry or a held miss of
  // its page. Otherwise it waits in a free place, which the lookup port
  // keeps by taking a lookup only while two places are free.
  integer w;
  reg [NW-1:0] same_held;
  reg [NW-1:0] held_ok;

  always @(*) begin
    for (w = 0; w < NW; w = w + 1) begin
      same_held[w] = held_valid_q[w] && (held_func_q[w] == miss_func) && (held_page_q[w] == miss_page);
      held_ok[w] = held_valid_q[w] && held_ask_q[w];
      held_ask[w] = may_ask[held_func_q[w]];
    end
  end

  wire miss_cur = miss_kind != KIND_PREFETCH;
  wire miss_ok = miss_valid && may_ask_q[miss_func];
  wire miss_merge = (|same_page) || (|same_held);
  wire miss_push = miss_ok && !miss_merge;
  wire [NW-1:0] held_free = ~held_valid_q;
  wire [NW-1:0] push_vec = miss_push ? (held_free & ~(held_free - 1'b1)) : {NW{1'b0}};

  // ALLOCATION
  // One request takes the lowest free slot per cycle, an owed retry ahead of
  // a held miss. A quarantine that ends with its retry still owed sends
  // the retry from its own slot. A slot named by this cycle's completion
  // waits a cycle, whether or not the tag matches, to keep the tag compare
  // off this path.
  wire [NS-1:0] free_first = free_vec & ~(free_vec - 1'b1);
  wire [NS-1:0] owe_cand = quar_vec & owe_q & ~due_q & ~cpl_vec & func_ok_q;
  wire [NS-1:0] owe_first = owe_cand & ~(owe_cand - 1'b1);
  wire [NW-1:0] held_first = held_ok & ~(held_ok - 1'b1);
  wire alloc_any = (|free_vec) && ((|owe_cand) || (|held_ok));
  wire alloc_owe = alloc_any && (|owe_cand);
  wire [NS-1:0] alloc_vec = alloc_any ? free_first : {NS{1'b0}};
  wire [NS-1:0] owe_taken = alloc_owe ? owe_first : {NS{1'b0}};
  wire [NW-1:0] held_taken = (alloc_any && !alloc_owe) ? held_first : {NW{1'b0}};
  wire alloc_ask = (|(owe_taken & slot_ask)) || (|(held_taken & held_ask));

  // The room flag is a flop loaded from the next held places, to keep the
  // count off the lookup ready output. A place stays held unless it is
  // taken or its function lost the right to ask, and a push fills one free
  // place. The late push only selects between two counts.
  wire [NW-1:0] held_stay = held_ok & ~held_taken;
  wire [2:0] stay_used = {2'd0, held_stay[0]} + {2'd0, held_stay[1]} + {2'd0, held_stay[2]}
      + {2'd0, held_stay[3]};
  wire push_any = miss_push && !(&held_valid_q);
  reg room_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b1;
    end else begin
      room_q <= push_any ? (stay_used <= 3'd1) : (stay_used <= 3'd2);
    end
  end

  assign lk_room = room_q;

  reg [5:0] alloc_func;
  reg [PW-1:0] alloc_page;
  reg alloc_cur;
  reg alloc_next;

  always @(*) begin
    alloc_func = 6'd0;
    alloc_page = {PW{1'b0}};
    alloc_cur  = 1'b0;
    alloc_next = 1'b0;
    for (s = 0; s < NS; s = s + 1) begin
      if (owe_taken[s]) begin
        alloc_func = func_q[s];
        alloc_page = page_q[s];
        alloc_cur  = want_cur_q[s];
        alloc_next = want_next_q[s];
      end
    end
    for (w = 0; w < NW; w = w + 1) begin
      if (held_taken[w]) begin
        alloc_func = held_func_q[w];
        alloc_page = held_page_q[w];
        alloc_cur  = held_cur_q[w];
        alloc_next = held_next_q[w];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= {NW{1'b0}};
      held_ask_q   <= {NW{1'b0}};
      held_cur_q   <= {NW{1'b0}};
      held_next_q  <= {NW{1'b0}};
      for (w = 0; w < NW; w = w + 1) begin
        held_func_q[w] <= 6'd0;
      end
    end else begin
      for (w = 0; w < NW; w = w + 1) begin
        held_ask_q[w] <= push_vec[w] ? may_ask[miss_func] : held_ask[w];

        // misses of functions that lost ATS, bus mastering or went into FLR
        if (!held_ok[w] || held_taken[w]) begin
          held_valid_q[w] <= 1'b0;
        end
        if (miss_ok && same_held[w]) begin
          held_cur_q[w]  <= held_cur_q[w] || miss_cur;
          held_next_q[w] <= held_next_q[w] || !miss_cur;
        end
        if (push_vec[w]) begin
          held_valid_q[w] <= 1'b1;
          held_func_q[w]  <= miss_func;
          held_cur_q[w]   <= miss_cur;
          held_next_q[w]  <= !miss_cur;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < NW; w = w + 1) begin
      if (push_vec[w]) begin
        held_page_q[w] <= miss_page;
      end
    end
  end

  // REQUEST OUTPUT
  wire [NS-1:0] req_vec = req_valid ? ({{(NS - 1) {1'b0}}, 1'b1} << req_slot_q) : {NS{1'b0}};
  wire req_take = req_valid && req_ready;
  wire req_load = !req_valid || req_ready;
  wire [NS-1:0] send_cand = send_ok & ~req_vec;
  wire [NS-1:0] send_first = send_cand & ~(send_cand - 1'b1);
  reg [SLW-1:0] send_slot;

  always @(*) begin
    send_slot = {SLW{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      if (send_first[s]) begin
        send_slot = s[SLW-1:0];
      end
    end
  end

  assign req_data = {
    req_page_q,
    12'd0,
    {(CM_TD_ADDR_LO - CM_TD_LEN_LO - 10) {1'b0}},
    10'd2,
    {(CM_TD_LEN_LO - CM_TD_TAG_LO - 10 + 2) {1'b0}},
    req_gen_q,
    req_slot_q,
    req_func_q
  };

  // SLOT UPDATE
  wire [TW-1:0] deadline_next = now_q + timeout;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NS; s = s + 1) begin
        st_q[s]       <= ST_FREE;
        func_q[s]     <= 6'd0;
        gen_q[s]      <= {GW{1'b0}};
        deadline_q[s] <= {TW{1'b0}};
      end
      func_ok_q   <= {NS{1'b0}};
      stale_q     <= {NS{1'b0}};
      due_q       <= {NS{1'b0}};
      owe_q       <= {NS{1'b0}};
      want_cur_q  <= {NS{1'b0}};
      want_next_q <= {NS{1'b0}};
    end else begin
      for (s = 0; s < NS; s = s + 1) begin
        func_ok_q[s] <= alloc_vec[s] ? alloc_ask : slot_ask[s];

        // deadlines
        if ((wait_vec[s] || quar_vec[s]) && (now_q == deadline_q[s])) begin
          due_q[s] <= 1'b1;
        end

        // completion
        if (cpl_vec[s] && cpl_live) begin
          due_q[s] <= 1'b0;
          if (retry_cpl) begin
            st_q[s]    <= ST_SEND;
            gen_q[s]   <= gen_q[s] + 1'b1;
            stale_q[s] <= 1'b0;
          end else begin
            st_q[s] <= ST_FREE;
          end
        end

        // timeout
        if (expire_vec[s]) begin
          st_q[s]       <= ST_QUAR;
          due_q[s]      <= 1'b0;
          owe_q[s]      <= retry_to;
          deadline_q[s] <= deadline_next;
        end

        // quarantine over, by a late completion or a second interval
        if (quar_vec[s] && ((cpl_vec[s] && cpl_late) || due_q[s])) begin
          due_q[s]   <= 1'b0;
          owe_q[s]   <= 1'b0;
          stale_q[s] <= 1'b0;
          if (owe_q[s] && func_ok_q[s]) begin
            st_q[s]  <= ST_SEND;
            gen_q[s] <= gen_q[s] + 1'b1;
          end else begin
            st_q[s] <= ST_FREE;
          end
        end
        if (quar_vec[s] && owe_q[s] && !func_ok_q[s]) begin
          owe_q[s] <= 1'b0;
        end
        if (owe_taken[s]) begin
          owe_q[s] <= 1'b0;
        end
        if (miss_ok && same_page[s]) begin
          want_cur_q[s]  <= want_cur_q[s] || miss_cur;
          want_next_q[s] <= want_next_q[s] || !miss_cur;
        end

        // new request
        if (alloc_vec[s]) begin
          st_q[s]        <= ST_SEND;
          func_q[s]      <= alloc_func;
          gen_q[s]       <= gen_q[s] + 1'b1;
          stale_q[s]     <= 1'b0;
          due_q[s]       <= 1'b0;
          want_cur_q[s]  <= alloc_cur;
          want_next_q[s] <= alloc_next;
        end

        // request sent, or dropped before it was presented
        if (req_take && req_vec[s]) begin
          st_q[s]       <= ST_WAIT;
          due_q[s]      <= 1'b0;
          deadline_q[s] <= deadline_next;
        end
        if (send_vec[s] && !req_vec[s] && !send_ok[s]) begin
          st_q[s] <= ST_FREE;
        end

        // outstanding requests overlapping a clear
        if ((send_vec[s] || wait_vec[s]) && overlap[s]) begin
          stale_q[s] <= 1'b1;
        end

        if (drop_vec[s]) begin
          st_q[s]  <= ST_FREE;
          due_q[s] <= 1'b0;
        end
      end
    end
  end

  // RX HOLD
  // A waiting slot stays waiting unless it is sent, completed or timed out,
  // and every way into waiting clears the due bit.
  reg [NS-1:0] due_wait_next;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      due_wait_next[s] = wait_vec[s] && !(req_take && req_vec[s]) && !expire_vec[s]
          && !(cpl_vec[s] && cpl_live) && !drop_vec[s] && (due_q[s] || (now_q == deadline_q[s]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= |due_wait_next;
    end
  end

  // Pages carry no reset; the slot state guards every use of them.
  always @(posedge clk) begin
    for (s = 0; s < NS; s = s + 1) begin
      if (alloc_vec[s]) begin
        page_q[s] <= alloc_page;
      end
    end
  end

  // REQUEST REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid  <= 1'b0;
      req_slot_q <= {SLW{1'b0}};
      req_func_q <= 6'd0;
      req_gen_q  <= {GW{1'b0}};
      req_page_q <= {PW{1'b0}};
    end else if (req_load) begin
      req_valid <= |send_cand;
      if (|send_cand) begin
        req_slot_q <= send_slot;
        req_func_q <= func_q[send_slot];
        req_gen_q  <= gen_q[send_slot];
        req_page_q <= page_q[send_slot];
      end
    end
  end

  // FAULT COUNT AND TIMER
  integer f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q   <= {TW{1'b0}};
      fault_q <= {NF{1'b0}};
      for (f = 0; f < NF; f = f + 1) begin
        fkind_q[f] <= FAULT_W;
      end
    end else begin
      now_q <= now_q + 1'b1;
      if (cpl_success) begin
        fault_q[cpl_func] <= 1'b0;
      end
      if (fault_now) begin
        fault_q[fault_func] <= !fault_second;
        fkind_q[fault_func] <= fault_kind;
      end
      for (f = 0; f < NF; f = f + 1) begin
        if (flr_busy[f]) begin
          fault_q[f] <= 1'b0;
        end
      end
    end
  end

  // INSTALL
  // A clear in the cycle of the install drops it. The test is taken per slot
  // against the slot's own page, so the completion only selects a ready bit.
  reg [NS-1:0] keep_ok;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      keep_ok[s] = wait_vec[s] && !stale_q[s] && !overlap[s] && (func_q[s] == cpl_func)
          && (gen_q[s] == cpl_gen);
    end
  end

  wire [PW-1:0] req_iova = page_q[cpl_slot];

  assign inst_keep = cpl_valid && (cpl_tag[9:SLW+GW] == 2'd0) && (cpl_status == CM_CPL_SC)
      && cpl_write && keep_ok[cpl_slot];

  assign inst_func = cpl_func;
  assign inst_page = req_iova;
  assign inst_addr = cpl_untr ? req_iova : ((cpl_page & ~cpl_mask) | (req_iova & cpl_mask));
  assign inst_untr = cpl_untr;
  assign inst_cur = want_cur_q[cpl_slot];
  assign inst_next = want_next_q[cpl_slot];

  // REPORTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_valid <= 1'b0;
      stop_func  <= 6'd0;
      stop_cause <= 3'd0;
      stop_page  <= {PW{1'b0}};
      err_valid  <= 1'b0;
      err_func   <= 6'd0;
      err_hdr    <= 128'd0;
    end else begin
      stop_valid <= stop_now;
      stop_func  <= stop_now ? fault_func : 6'd0;
      stop_cause <= stop_now ? stop_cause_now : 3'd0;
      stop_page  <= stop_now ? page_q[fault_slot] : {PW{1'b0}};
      err_valid  <= cpl_unexp;
      err_func   <= cpl_unexp ? cpl_func : 6'd0;
      err_hdr    <= cpl_unexp ? cpl_hdr : 128'd0;
    end
  end

  assign ev_req   = req_done && req_sent;
  assign ev_fault = fault_now;
  assign ev_unexp = cpl_unexp || cpl_stale;

endmodule
