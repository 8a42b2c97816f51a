// Assertions for MSI-X.
module cm_msix_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rb_valid,
    input logic         rb_write,
    input logic         msix_rb_hit,
    input logic [ 31:0] msix_rb_rdata,
    input logic [ 32:0] msix_en,
    input logic [ 32:0] msix_fmask,
    input logic [ 32:0] bus_master_en,
    input logic [ 32:0] ctl_flr_busy,
    input logic         dma_msix_valid,
    input logic [  5:0] dma_msix_func,
    input logic         dma_msix_vec,
    input logic         sfe_health_event,
    input logic         ctl_msix_err,
    input logic         msix_txa_valid,
    input logic         txa_msix_ready,
    input logic         msix_txa_sop,
    input logic         msix_txa_eop,
    input logic [127:0] msix_txa_data,
    input logic         txa_msix_done,
    input logic         txa_msix_sent,
    input logic [ 65:0] pending_q,
    input logic [ 65:0] table_mask_q,
    input logic [  6:0] out_index_q
);

  `include "cm_defs.vh"
  `include "cm_tlp.vh"

  localparam int NF = CM_NFUNC;
  localparam int NV = 2 * NF;

  // PORT STATE
  logic inside_q;  // the descriptor was taken
  logic stalled_q;  // the beat on the port was offered last cycle too

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q  <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      if (msix_txa_valid && txa_msix_ready) begin
        inside_q <= !msix_txa_eop;
      end
      stalled_q <= msix_txa_valid && !txa_msix_ready;
    end
  end

  wire start = msix_txa_valid && !inside_q && !stalled_q;
  wire last_taken = msix_txa_valid && txa_msix_ready && msix_txa_eop;
  wire [5:0] out_func = out_index_q[6:1];

  // REGISTER BUS
  a_hit_after_access :
  assert property (@(posedge clk) disable iff (!rst_n) msix_rb_hit |-> $past(rb_valid))
  else $error("cm_msix: hit without an access");

  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !msix_rb_hit || $past(
      rb_write
  ) |-> msix_rb_rdata == 32'd0)
  else $error("cm_msix: read data without a read hit");

  // MESSAGE STREAM
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_txa_valid && !txa_msix_ready && inside_q |=> msix_txa_valid && $stable(
      {msix_txa_sop, msix_txa_eop, msix_txa_data}
  ))
  else $error("cm_msix: beat changed or withdrawn before it was taken");

  a_first_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_txa_valid && !txa_msix_ready && !inside_q |=> !msix_txa_valid || $stable(
      {msix_txa_sop, msix_txa_eop, msix_txa_data}
  ))
  else $error("cm_msix: descriptor changed before it was taken");

  // A descriptor is offered only if its vector could be sent in the cycle
  // before, and it is withdrawn only when that ends.
  logic [NV-1:0] allowed_now;
  logic [NV-1:0] allowed_q;

  always_comb begin
    for (int i = 0; i < NV; i++) begin
      allowed_now[i] = !table_mask_q[i] && msix_en[i/2] && !msix_fmask[i/2] && bus_master_en[i/2]
          && !ctl_flr_busy[i/2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q <= '0;
    end else begin
      allowed_q <= allowed_now;
    end
  end

  a_first_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_txa_valid && !inside_q |-> allowed_q[out_index_q])
  else $error("cm_msix: vector %0d offered while it may not be sent", $sampled(out_index_q));

  a_withdraw_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_txa_valid && !txa_msix_ready && !inside_q ##1 !msix_txa_valid |->
      !allowed_q[out_index_q])
  else $error("cm_msix: vector %0d withdrawn while it could be sent", $sampled(out_index_q));

  // PENDING BITS
  logic [NV-1:0] event_vec;

  always_comb begin
    event_vec = '0;
    if (dma_msix_valid && dma_msix_func < NF) event_vec[2*dma_msix_func+dma_msix_vec] = 1'b1;
    if (sfe_health_event) event_vec[0] = 1'b1;
    if (ctl_msix_err) event_vec[1] = 1'b1;
  end

  // MESSAGES ON THE TX ARBITER
  // The arbiter withdraws a message whose first beat it took when bus
  // mastering of its function is off or the function is in FLR in any cycle
  // until the message starts on TX, and it sees both a cycle late. The
  // vector is then pending again. The arbiter reports each message, oldest
  // first, as started or withdrawn.
  typedef struct {
    int index;
    bit lost;
  } held_t;

  logic [NF-1:0] kill_q;
  held_t held[$];
  bit port_lost_q;  // the message on the port, since its first beat was taken

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= '1;
    end else begin
      kill_q <= ~bus_master_en | ctl_flr_busy;
    end
  end

  // Pending bits as the host sees them: set by an event or a withdrawal,
  // cleared when the message's last beat is taken unless an event arrives in
  // that cycle.
  logic [NV-1:0] expect_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_pending_q <= '0;
      held.delete();
      port_lost_q <= 1'b0;
    end else begin
      logic [NV-1:0] lost_now;
      bit port_lost;
      lost_now  = '0;
      port_lost = (inside_q && port_lost_q) || kill_q[out_func];
      if (msix_txa_valid && txa_msix_ready) port_lost_q <= port_lost;

      foreach (held[n]) begin
        if (!held[n].lost && kill_q[held[n].index/2] && !(txa_msix_done && n == 0)) begin
          held[n].lost = 1'b1;
          lost_now[held[n].index] = 1'b1;
        end
      end
      if (txa_msix_done) begin
        if (held.size() == 0) begin
          $error("cm_msix: the TX arbiter reports a message that it never took");
        end else begin
          a_sent_as_kept :
          assert (txa_msix_sent == !held[0].lost)
          else
            $error(
                "cm_msix: vector %0d reported %s by the TX arbiter",
                held[0].index,
                txa_msix_sent ? "sent after it was withdrawn" : "withdrawn while it could go"
            );
          void'(held.pop_front());
        end
      end
      if (last_taken) begin
        held.push_back('{index: int'(out_index_q), lost: port_lost});
        if (port_lost) lost_now[out_index_q] = 1'b1;
      end

      for (int i = 0; i < NV; i++) begin
        if (ctl_flr_busy[i/2]) expect_pending_q[i] <= 1'b0;
        else if (event_vec[i] || lost_now[i]) expect_pending_q[i] <= 1'b1;
        else if (last_taken && out_index_q == i) expect_pending_q[i] <= 1'b0;
      end
    end
  end

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held.size() <= 4)
  else $error("cm_msix: %0d messages on the TX arbiter, more than its posted port holds", held.size());

  a_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> expect_pending_q[out_index_q])
  else $error("cm_msix: second message of vector %0d without a new event", out_index_q);

  genvar v;
  generate
    for (v = 0; v < NV; v++) begin : g_vec
      a_pending :
      assert property (@(posedge clk) disable iff (!rst_n) pending_q[v] == expect_pending_q[v])
      else
        $error(
            "cm_msix: vector %0d pending bit %0d, expected %0d",
            v,
            $sampled(
                pending_q[v]
            ),
            $sampled(
                expect_pending_q[v]
            )
        );

      a_flr_reset :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_flr_busy[v/2] |=> !pending_q[v] && table_mask_q[v])
      else $error("cm_msix: vector %0d not reset by FLR", v);
    end
  endgenerate

  // RESET
  // Flops are first reset by the clock edge that samples them, so the check
  // starts one edge into reset. The count is set by an initial block because
  // a random start state would otherwise pass for a reset already seen.
  int reset_edges;

  initial reset_edges = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges <= 0;
    end else begin
      reset_edges <= reset_edges + 1;
      if (reset_edges > 0) begin
        a_reset_quiet :
        assert (!msix_txa_valid && !msix_rb_hit)
        else $error("cm_msix: transfer offered in reset");
      end
    end
  end

endmodule

bind cm_msix cm_msix_chk u_cm_msix_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rb_valid        (rb_valid),
    .rb_write        (rb_write),
    .msix_rb_hit     (msix_rb_hit),
    .msix_rb_rdata   (msix_rb_rdata),
    .msix_en         (msix_en),
    .msix_fmask      (msix_fmask),
    .bus_master_en   (bus_master_en),
    .ctl_flr_busy    (ctl_flr_busy),
    .dma_msix_valid  (dma_msix_valid),
    .dma_msix_func   (dma_msix_func),
    .dma_msix_vec    (dma_msix_vec),
    .sfe_health_event(sfe_health_event),
    .ctl_msix_err    (ctl_msix_err),
    .msix_txa_valid  (msix_txa_valid),
    .txa_msix_ready  (txa_msix_ready),
    .msix_txa_sop    (msix_txa_sop),
    .msix_txa_eop    (msix_txa_eop),
    .msix_txa_data   (msix_txa_data),
    .txa_msix_done   (txa_msix_done),
    .txa_msix_sent   (txa_msix_sent),
    .pending_q       (pending_q),
    .table_mask_q    (table_mask_q),
    .out_index_q     (out_index_q)
);
