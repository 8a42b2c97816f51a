`include "cm_formal_ref.svh"

// FIFO ORDER
// Every entry leaves once, in push order and unchanged.
module cm_formal_fifo_sva #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             full,
    input logic             empty,
    input logic [     AW:0] count
);

  logic [WIDTH-1:0] entries  [$];
  logic [WIDTH-1:0] expected;
  int               size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries.delete();
      expected <= '0;
      size     <= 0;
    end else begin
      if (pop && !empty && entries.size() != 0) begin
        void'(entries.pop_front());
      end
      if (push && !full) begin
        entries.push_back(push_data);
      end
      expected <= (entries.size() != 0) ? entries[0] : '0;
      size     <= entries.size();
    end
  end

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !empty |-> pop_data == expected)
  else $error("cm_fifo: popped entry is not the oldest one pushed");

  a_fifo_kept :
  assert property (@(posedge clk) disable iff (!rst_n) count == size)
  else $error("cm_fifo: holds %0d entries, %0d were pushed and not popped", count, size);

endmodule

bind cm_fifo cm_formal_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW(AW)
) u_cm_formal_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .pop(pop),
    .pop_data(pop_data),
    .full(full),
    .empty(empty),
    .count(count)
);

// POSTED MERGE
// A TLP is passed whole, beat by beat, and a waiting beat stays on the port
// unless its producer withdraws it.
module cm_formal_pmux_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] in_valid,
    input logic [  2:0] in_ready,
    input logic [  2:0] in_sop,
    input logic [  2:0] in_eop,
    input logic [383:0] in_data,
    input logic         out_valid,
    input logic         out_ready,
    input logic         out_sop,
    input logic         out_eop,
    input logic [127:0] out_data
);

  logic [2:0] inside_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 3'b000;
    end else begin
      for (int p = 0; p < 3; p++) begin
        if (in_valid[p] && in_ready[p]) begin
          inside_q[p] <= !in_eop[p];
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 3; g++) begin : g_producer
      a_pmux_whole :
      assert property (@(posedge clk) disable iff (!rst_n)
          inside_q[g] |-> (in_ready & ~(3'b001 << g)) == 3'b000)
      else $error("cm_txa_pmux: another producer served inside a TLP of producer %0d", g);

      a_pmux_through :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_ready[g] |-> in_valid[g] && out_sop == in_sop[g] && out_eop == in_eop[g] &&
          out_data == in_data[128*g+:128])
      else $error("cm_txa_pmux: beat of producer %0d not passed as offered", g);
    end
  endgenerate

  a_pmux_one :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |-> $onehot(in_ready))
  else $error("cm_txa_pmux: posted beat taken from %b", in_ready);

  a_pmux_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_valid && out_ready) |-> in_ready == 3'b000)
  else $error("cm_txa_pmux: producer beat taken with no posted transfer");

  // Only a withdrawn first beat may leave the port untaken.
  a_pmux_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid ? ($stable(
      out_sop
  ) && $stable(
      out_eop
  ) && $stable(
      out_data
  )) : $past(
      out_sop
  ))
  else $error("cm_txa_pmux: posted beat changed or withdrawn before it was taken");

endmodule

bind cm_txa_pmux cm_formal_pmux_sva u_cm_formal_pmux_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_sop(in_sop),
    .in_eop(in_eop),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_sop(out_sop),
    .out_eop(out_eop),
    .out_data(out_data)
);

// ROUND ROBIN
// A port that stays ready sees at most one ordinary grant to each other
// ordinary port before its own. Grants made while an expired completion is
// ready do not move the rotation and are not counted.
module cm_formal_arb_sva #(
    parameter PORTS = 5,
    parameter EXP   = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] ready_q,
    input logic [PORTS-1:0] urgent,
    input logic             any_urgent,
    input logic             grant,
    input logic [      2:0] grant_port
);

  logic [PORTS*4-1:0] passed;

  cm_ref_arb_passed #(
      .PORTS(PORTS),
      .EXP  (EXP)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .ready_q(ready_q),
      .any_urgent(any_urgent),
      .grant(grant),
      .grant_port(grant_port),
      .passed(passed)
  );

  genvar g;
  generate
    for (g = 0; g < PORTS; g++) begin : g_port
      if (g != EXP) begin : g_ordinary
        a_arb_fair :
        assert property (@(posedge clk) disable iff (!rst_n) passed[g*4+:4] <= PORTS - 2)
        else $error("cm_txa_arb: port %0d passed over %0d times", g, passed[g*4+:4]);
      end
    end
  endgenerate

  a_arb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> ready_q[grant_port])
  else $error("cm_txa_arb: port %0d granted while not ready", grant_port);

  a_arb_lane_first :
  assert property (@(posedge clk) disable iff (!rst_n) grant && ready_q[EXP] |-> grant_port == EXP)
  else $error("cm_txa_arb: port %0d granted ahead of the expired lane", grant_port);

  a_arb_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && !ready_q[EXP] && urgent != '0 |-> urgent[grant_port])
  else $error("cm_txa_arb: port %0d granted ahead of an expired completion", grant_port);

endmodule

bind cm_txa_arb cm_formal_arb_sva #(
    .PORTS(PORTS),
    .EXP  (EXP)
) u_cm_formal_arb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ready_q(ready_q),
    .urgent(urgent),
    .any_urgent(any_urgent),
    .grant(grant),
    .grant_port(grant_port)
);

// REGISTER COMPLETIONS BEHIND POSTED TLPS
// Every register completion starts on TX after every posted TLP whose first
// beat was taken in an earlier cycle, and TLPs never interleave on TX.
module cm_formal_txa_sva #(
    parameter PORTS = 5,
    parameter RXD   = 0,
    parameter PST   = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      2:0] posted_valid,
    input logic [      2:0] posted_ready,
    input logic [      2:0] posted_sop,
    input logic             rxd_first,
    input logic             stream,
    input logic [      2:0] stream_port,
    input logic [PORTS-1:0] beat_sop,
    input logic [PORTS-1:0] beat_eop
);

  logic posted_first;
  logic stream_sop;
  logic stream_eop;
  logic posted_sent;
  logic rxd_sent;

  assign posted_first = |(posted_valid & posted_ready & posted_sop);
  assign stream_sop   = beat_sop[stream_port];
  assign stream_eop   = beat_eop[stream_port];
  assign posted_sent  = stream && stream_sop && stream_port == PST;
  assign rxd_sent     = stream && stream_sop && stream_port == RXD;

  // Posted TLPs each waiting register completion still has to let go first
  int posted_open;
  int owed[$];
  int owed_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_open <= 0;
      owed_first  <= 0;
      owed.delete();
    end else begin
      posted_open <= posted_open + int'(posted_first) - int'(posted_sent);
      if (posted_sent) begin
        foreach (owed[i]) begin
          if (owed[i] != 0) begin
            owed[i] = owed[i] - 1;
          end
        end
      end
      if (rxd_sent && owed.size() != 0) begin
        void'(owed.pop_front());
      end
      if (rxd_first) begin
        owed.push_back(posted_open - int'(posted_sent));
      end
      owed_first <= (owed.size() != 0) ? owed[0] : 0;
    end
  end

  a_txa_posted_first :
  assert property (@(posedge clk) disable iff (!rst_n) rxd_sent |-> owed_first == 0)
  else $error("cm_txa: register completion started ahead of %0d posted TLPs", owed_first);

  // TLPs on the stream
  logic       stream_inside_q;
  logic [2:0] stream_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_inside_q <= 1'b0;
      stream_port_q   <= 3'd0;
    end else if (stream) begin
      stream_inside_q <= !stream_eop;
      stream_port_q   <= stream_port;
    end
  end

  a_txa_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream && stream_inside_q |-> stream_port == stream_port_q && !stream_sop)
  else $error("cm_txa: beat of port %0d inside a TLP of port %0d", stream_port, stream_port_q);

  a_txa_start :
  assert property (@(posedge clk) disable iff (!rst_n) stream && !stream_inside_q |-> stream_sop)
  else $error("cm_txa: TLP of port %0d started without its first beat", stream_port);

endmodule

bind cm_txa cm_formal_txa_sva #(
    .PORTS(PORTS),
    .RXD  (RXD),
    .PST  (PST)
) u_cm_formal_txa_sva (
    .clk(clk),
    .rst_n(rst_n),
    .posted_valid({atc_txa_inv_valid, msix_txa_valid, dma_txa_valid}),
    .posted_ready({txa_atc_inv_ready, txa_msix_ready, txa_dma_ready}),
    .posted_sop({atc_txa_inv_sop, msix_txa_sop, dma_txa_sop}),
    .rxd_first(rxd_txa_valid && txa_rxd_ready && rxd_txa_sop),
    .stream(stream),
    .stream_port(cur_port_q),
    .beat_sop(beat_sop),
    .beat_eop(beat_eop)
);

// POOL WORDS HANDED OUT
// Each pool hands out its committed words in ring order, each word to one
// job, and a held read gets min(wanted, level).
module cm_formal_take_sva #(
    parameter NFUNC = 33
) (
    input logic                clk,
    input logic                rst_n,
    input logic                hrt_pool_req_valid,
    input logic                pool_hrt_req_ready,
    input logic [         5:0] hrt_pool_req_func,
    input logic [         3:0] hrt_pool_req_words,
    input logic                pool_hrt_gnt_valid,
    input logic [         3:0] pool_hrt_gnt_words,
    input logic                pool_hrt_gnt_blocked,
    input logic                hrt_job_push,
    input logic                dma_job_push,
    input logic                seed_job_push,
    input logic [        19:0] job_data,
    input logic                commit_valid,
    input logic [         5:0] commit_func,
    input logic [   NFUNC-1:0] zero_clear,
    input logic [NFUNC*10-1:0] level,
    input logic                take_valid,
    input logic [         5:0] take_func,
    input logic [         4:0] take_words
);

  localparam POOL_WORDS = 512;
  localparam DIGEST_WORDS = 8;

  logic       job_push;
  logic [5:0] job_func;
  logic [8:0] job_start;
  logic [4:0] job_words;

  assign job_push  = hrt_job_push || dma_job_push || seed_job_push;
  assign job_func  = job_data[19:14];
  assign job_start = job_data[13:5];
  assign job_words = job_data[4:0];

  // Held-read request in flight, one at a time
  logic        request_q;
  logic [ 5:0] request_func_q;
  logic [ 3:0] wanted_q;
  logic [10:0] held_at_request_q;
  logic [10:0] held_left         [NFUNC];

  genvar g;
  generate
    for (g = 0; g < NFUNC; g++) begin : g_pool
      logic        commit_here;
      logic        job_here;
      logic [10:0] held_q;
      logic [ 8:0] next_q;
      logic [ 4:0] take_ahead;

      assign commit_here = commit_valid && commit_func == g;
      assign job_here    = job_push && job_func == g;
      assign take_ahead  = (take_valid && take_func == g) ? take_words : 5'd0;
      assign held_left[g] = zero_clear[g] ? 11'd0 : held_q - (job_here ? 11'(job_words) : 11'd0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q <= 11'd0;
          next_q <= 9'd0;
        end else if (zero_clear[g]) begin
          held_q <= 11'd0;
          next_q <= 9'd0;
        end else begin
          held_q <= held_q + (commit_here ? 11'(DIGEST_WORDS) : 11'd0) -
                    (job_here ? 11'(job_words) : 11'd0);
          next_q <= next_q + (job_here ? 9'(job_words) : 9'd0);
        end
      end

      a_take_next :
      assert property (@(posedge clk) disable iff (!rst_n) job_here |-> job_start == next_q)
      else $error("cm_pool_take: job of pool %0d starts at %0d, not %0d", g, job_start, next_q);

      a_take_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          job_here |-> job_words != 5'd0 && job_words <= held_q)
      else $error("cm_pool_take: job of %0d words from pool %0d holding %0d", job_words, g, held_q);

      a_take_level :
      assert property (@(posedge clk) disable iff (!rst_n)
          {1'b0, level[g*10+:10]} + take_ahead == held_q && held_q <= POOL_WORDS)
      else
        $error(
            "cm_pool_take: level %0d of pool %0d, %0d words committed and not handed out",
            level[g*10+:10],
            g,
            held_q
        );
    end
  endgenerate

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q         <= 1'b0;
      request_func_q    <= 6'd0;
      wanted_q          <= 4'd0;
      held_at_request_q <= 11'd0;
    end else if (hrt_pool_req_valid && pool_hrt_req_ready) begin
      request_q         <= hrt_pool_req_func < NFUNC;
      request_func_q    <= hrt_pool_req_func;
      wanted_q          <= hrt_pool_req_words;
      held_at_request_q <= (hrt_pool_req_func < NFUNC) ? held_left[hrt_pool_req_func] : 11'd0;
    end else begin
      if (pool_hrt_gnt_valid) begin
        request_q <= 1'b0;
      end
      if (request_q && zero_clear[request_func_q]) begin
        held_at_request_q <= 11'd0;
      end
    end
  end

  a_take_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_q && pool_hrt_gnt_valid |-> pool_hrt_gnt_words <= wanted_q &&
      (pool_hrt_gnt_blocked || pool_hrt_gnt_words == wanted_q ||
      pool_hrt_gnt_words >= held_at_request_q))
  else
    $error(
        "cm_pool_take: grant of %0d words for %0d wanted with %0d held",
        pool_hrt_gnt_words,
        wanted_q,
        held_at_request_q
    );

endmodule

bind cm_pool_take cm_formal_take_sva u_cm_formal_take_sva (
    .clk(clk),
    .rst_n(rst_n),
    .hrt_pool_req_valid(hrt_pool_req_valid),
    .pool_hrt_req_ready(pool_hrt_req_ready),
    .hrt_pool_req_func(hrt_pool_req_func),
    .hrt_pool_req_words(hrt_pool_req_words),
    .pool_hrt_gnt_valid(pool_hrt_gnt_valid),
    .pool_hrt_gnt_words(pool_hrt_gnt_words),
    .pool_hrt_gnt_blocked(pool_hrt_gnt_blocked),
    .hrt_job_push(hrt_job_push),
    .dma_job_push(dma_job_push),
    .seed_job_push(seed_job_push),
    .job_data(job_data),
    .commit_valid(commit_valid),
    .commit_func(commit_func),
    .zero_clear(zero_clear),
    .level(level),
    .take_valid(take_valid),
    .take_func(take_func),
    .take_words(take_words)
);

// ERROR QUEUE
// Every error is queued once or set as a pending bit that later gives one
// overflow record, so the error port follows a reference queue written from
// the error-report rules.
module cm_formal_errq_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         rxd_ctl_err_valid,
    input logic [  5:0] rxd_ctl_err_func,
    input logic [  2:0] rxd_ctl_err_type,
    input logic [127:0] rxd_ctl_err_hdr,
    input logic         atc_ctl_err_valid,
    input logic [  5:0] atc_ctl_err_func,
    input logic [127:0] atc_ctl_err_hdr,
    input logic         pool_ctl_ded_valid,
    input logic [  5:0] pool_ctl_ded_func,
    input logic         cnd_ctl_kat_fail,
    input logic         err_valid,
    input logic         err_ready,
    input logic [  5:0] err_func,
    input logic [  2:0] err_type,
    input logic         err_hdr_valid,
    input logic         err_overflow,
    input logic [127:0] err_hdr
);

  `include "cm_formal_errq_ref.svh"

  a_errq_valid :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid == ref_valid)
  else $error("cm_ctl_errq: err_valid %0d, reference queue holds %0d", err_valid, ref_count_q);

  a_errq_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_valid |-> {err_func, err_type, err_hdr_valid, err_overflow, err_hdr} == ref_head_rec)
  else
    $error(
        "cm_ctl_errq: record (func, type, overflow) %0d %0d %0d, reference %0d %0d %0d",
        err_func,
        err_type,
        err_overflow,
        ref_head_rec[138:133],
        ref_head_rec[132:130],
        ref_head_rec[128]
    );

endmodule

bind cm_ctl_errq cm_formal_errq_sva u_cm_formal_errq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rxd_ctl_err_valid(rxd_ctl_err_valid),
    .rxd_ctl_err_func(rxd_ctl_err_func),
    .rxd_ctl_err_type(rxd_ctl_err_type),
    .rxd_ctl_err_hdr(rxd_ctl_err_hdr),
    .atc_ctl_err_valid(atc_ctl_err_valid),
    .atc_ctl_err_func(atc_ctl_err_func),
    .atc_ctl_err_hdr(atc_ctl_err_hdr),
    .pool_ctl_ded_valid(pool_ctl_ded_valid),
    .pool_ctl_ded_func(pool_ctl_ded_func),
    .cnd_ctl_kat_fail(cnd_ctl_kat_fail),
    .err_valid(err_valid),
    .err_ready(err_ready),
    .err_func(err_func),
    .err_type(err_type),
    .err_hdr_valid(err_hdr_valid),
    .err_overflow(err_overflow),
    .err_hdr(err_hdr)
);
