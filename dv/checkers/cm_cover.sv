// Cover points of the test plan.
module cm_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [32:0] ctl_flr_busy,
    input logic [32:0] hrt_pool_wait,
    input logic [31:0] dma_inflight,
    input logic [32:0] dma_pool_ring_on,
    input logic [32:0] pool_dma_avail,
    input logic        pool_hrt_word_valid,
    input logic        pool_hrt_word_bad,
    input logic        err_valid,
    input logic        err_ready,
    input logic        err_overflow
);

  logic [32:0] flr_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_busy_q <= '0;
    end else begin
      flr_busy_q <= ctl_flr_busy;
    end
  end

  // FLR MEETS A SHARED REFILL
  // A VF enters FLR with held reads waiting and ring entries in flight, and
  // another VF waits for words from the same refills.
  wire [32:0] flr_start = ctl_flr_busy & ~flr_busy_q;
  wire [32:0] flr_busy_work = flr_start & hrt_pool_wait & {dma_inflight, 1'b0};
  wire [32:0] refill_wait = hrt_pool_wait | (dma_pool_ring_on & ~pool_dma_avail);

  c_flr_held_dma_refill :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|flr_busy_work) && (|(refill_wait & ~flr_busy_work & ~33'd1)));

  // DOUBLE ERROR IN A HELD READ
  c_ded_held_read :
  cover property (@(posedge clk) disable iff (!rst_n) pool_hrt_word_valid && pool_hrt_word_bad);

  // ERROR QUEUE OVERFLOW
  c_errq_overflow_record :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && err_ready && err_overflow);

endmodule

module cm_cover_sfe_src (
    input logic clk,
    input logic rst_n,
    input logic fail,
    input logic flush,
    input logic s2_last_q
);

  // A health failure on the last sample of a window whose first block the
  // conditioner has already taken.
  c_fail_last_sample_compressing :
  cover property (@(posedge clk) disable iff (!rst_n) flush && fail && s2_last_q);

endmodule

module cm_cover_atc_slots (
    input logic        clk,
    input logic        rst_n,
    input logic        clr_valid,
    input logic [32:0] func_clr,
    input logic [ 7:0] send_vec,
    input logic [ 7:0] wait_vec,
    input logic [ 7:0] free_vec,
    input logic [ 7:0] overlap,
    input logic [ 3:0] held_valid_q,
    input logic        cpl_stale
);

  // INVALIDATE CROSSING A REQUEST
  c_inval_crosses_request :
  cover property (@(posedge clk) disable iff (!rst_n)
      clr_valid && !(|func_clr) && (|((send_vec | wait_vec) & overlap)));

  c_stale_completion :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_stale);

  // SLOTS AND HELD MISSES FULL
  c_atc_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_vec == '0);

  c_atc_misses_full :
  cover property (@(posedge clk) disable iff (!rst_n) &held_valid_q);

endmodule

module cm_cover_atc_inval (
    input logic        clk,
    input logic        rst_n,
    input logic        queue_full,
    input logic [32:0] any_pending,
    input logic        start_sweep
);

  c_inval_full_pending :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full && (|any_pending));

  c_inval_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) start_sweep);

endmodule

module cm_cover_dma (
    input logic        clk,
    input logic        rst_n,
    input logic        prefetch_go,
    input logic [ 7:0] prefetch_next,
    input logic [ 4:0] prefetch_hold_ring_q,
    input logic [51:0] prefetch_page,
    input logic        atc_dma_stop_valid,
    input logic [ 5:0] atc_dma_stop_func,
    input logic [51:0] atc_dma_stop_page
);

  // WRAP PREFETCHES
  // A prefetch whose next page index is 0 asks for the ring's first page
  // again. Its page is kept per ring until the next wrap.
  logic [31:0] wrap_seen_q;
  logic [51:0] wrap_page_q [32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_seen_q <= '0;
    end else if (prefetch_go && prefetch_next == 8'd0) begin
      wrap_seen_q[prefetch_hold_ring_q] <= 1'b1;
      wrap_page_q[prefetch_hold_ring_q] <= prefetch_page;
    end
  end

  wire [4:0] stop_ring = atc_dma_stop_func[4:0] - 5'd1;

  c_ring_wrap_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
      atc_dma_stop_valid && atc_dma_stop_func != 6'd0 && wrap_seen_q[stop_ring]
      && wrap_page_q[stop_ring] == atc_dma_stop_page);

endmodule

module cm_cover_dma_regs (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] start_q,
    input logic [31:0] bad_size,
    input logic [31:0] bad_base,
    input logic [31:0] stop_hit,
    input logic [ 2:0] stop_cause,
    input logic        doorbell_bad
);

  `include "cm_regs.vh"

  // SHUTDOWN CAUSES
  c_shutdown_doorbell :
  cover property (@(posedge clk) disable iff (!rst_n) doorbell_bad);

  c_shutdown_base :
  cover property (@(posedge clk) disable iff (!rst_n) |(start_q & bad_base & ~bad_size));

  c_shutdown_size :
  cover property (@(posedge clk) disable iff (!rst_n) |(start_q & bad_size));

  c_shutdown_xlat_w :
  cover property (@(posedge clk) disable iff (!rst_n) (|stop_hit) && stop_cause == CM_CAUSE_XLAT_W);

  c_shutdown_xlat_ur :
  cover property (@(posedge clk) disable iff (!rst_n) (|stop_hit) && stop_cause == CM_CAUSE_XLAT_UR);

  c_shutdown_xlat_ca :
  cover property (@(posedge clk) disable iff (!rst_n) (|stop_hit) && stop_cause == CM_CAUSE_XLAT_CA);

  c_shutdown_xlat_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|stop_hit) && stop_cause == CM_CAUSE_XLAT_TIMEOUT);

endmodule

module cm_cover_msix (
    input logic        clk,
    input logic        rst_n,
    input logic [32:0] msix_en,
    input logic [32:0] msix_fmask,
    input logic [32:0] bus_master_en,
    input logic [65:0] event_hot,
    input logic [65:0] table_mask_q,
    input logic [65:0] allow_vec,
    input logic [65:0] pending_q,
    input logic [65:0] out_hot_q,
    input logic        out_done,
    input logic        out_withdraw
);

  logic [65:0] enabled;
  logic [65:0] masked;
  logic [65:0] mastering;

  always_comb begin
    for (int v = 0; v < 66; v++) begin
      enabled[v]   = msix_en[v/2];
      masked[v]    = msix_fmask[v/2];
      mastering[v] = bus_master_en[v/2];
    end
  end

  // Vectors whose pending bit has waited on a mask, a disable or bus
  // mastering since their last message.
  logic [65:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= (held_q | (pending_q & ~(~table_mask_q & allow_vec))) & pending_q;
    end
  end

  // EVENTS WHILE BLOCKED
  c_msix_vector_masked :
  cover property (@(posedge clk) disable iff (!rst_n) |(event_hot & table_mask_q & enabled));

  c_msix_function_masked :
  cover property (@(posedge clk) disable iff (!rst_n) |(event_hot & masked & enabled));

  c_msix_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) |(event_hot & ~enabled));

  c_msix_bus_master_off :
  cover property (@(posedge clk) disable iff (!rst_n) |(event_hot & enabled & ~mastering));

  // RELEASE
  c_msix_pending_sent :
  cover property (@(posedge clk) disable iff (!rst_n) out_done && (|(out_hot_q & held_q)));

  c_msix_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) out_withdraw);

endmodule

module cm_cover_txa (
    input logic        clk,
    input logic        rst_n,
    input logic [ 4:0] head_valid,
    input logic [ 7:0] ph_left,
    input logic [11:0] pd_left,
    input logic [ 7:0] nph_left,
    input logic [11:0] npd_left,
    input logic [ 7:0] cplh_left,
    input logic [11:0] cpld_left,
    input logic        ph_inf,
    input logic        pd_inf,
    input logic        nph_inf,
    input logic        npd_inf,
    input logic        cplh_inf,
    input logic        cpld_inf
);

  // Ports 0 to 2 carry completions, port 3 posted and port 4 non-posted TLPs.
  wire cpl_waits = |head_valid[2:0];
  wire posted_waits = head_valid[3];
  wire request_waits = head_valid[4];

  // CREDITS AT ZERO
  c_ph_zero :
  cover property (@(posedge clk) disable iff (!rst_n) posted_waits && !ph_inf && ph_left == '0);

  c_pd_zero :
  cover property (@(posedge clk) disable iff (!rst_n) posted_waits && !pd_inf && pd_left == '0);

  c_nph_zero :
  cover property (@(posedge clk) disable iff (!rst_n) request_waits && !nph_inf && nph_left == '0);

  c_npd_zero :
  cover property (@(posedge clk) disable iff (!rst_n) request_waits && !npd_inf && npd_left == '0);

  c_cplh_zero :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_waits && !cplh_inf && cplh_left == '0);

  c_cpld_zero :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_waits && !cpld_inf && cpld_left == '0);

endmodule

module cm_cover_hrt (
    input logic clk,
    input logic rst_n,
    input logic free_any
);

  c_hrt_full :
  cover property (@(posedge clk) disable iff (!rst_n) !free_any);

endmodule

module cm_cover_errq (
    input logic clk,
    input logic rst_n,
    input logic errq_spill
);

  c_errq_spill :
  cover property (@(posedge clk) disable iff (!rst_n) errq_spill);

endmodule

bind cm_top cm_cover u_cm_cover (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .ctl_flr_busy       (ctl_flr_busy),
    .hrt_pool_wait      (hrt_pool_wait),
    .dma_inflight       (u_dma.inflight),
    .dma_pool_ring_on   (dma_pool_ring_on),
    .pool_dma_avail     (pool_dma_avail),
    .pool_hrt_word_valid(pool_hrt_word_valid),
    .pool_hrt_word_bad  (pool_hrt_word_bad),
    .err_valid          (err_valid),
    .err_ready          (err_ready),
    .err_overflow       (err_overflow)
);

bind cm_sfe_src cm_cover_sfe_src u_cm_cover_sfe_src (
    .clk      (clk),
    .rst_n    (rst_n),
    .fail     (fail),
    .flush    (flush),
    .s2_last_q(s2_last_q)
);

bind cm_atc_slots cm_cover_atc_slots u_cm_cover_atc_slots (
    .clk         (clk),
    .rst_n       (rst_n),
    .clr_valid   (clr_valid),
    .func_clr    (func_clr),
    .send_vec    (send_vec),
    .wait_vec    (wait_vec),
    .free_vec    (free_vec),
    .overlap     (overlap),
    .held_valid_q(held_valid_q),
    .cpl_stale   (cpl_stale)
);

bind cm_atc_inval cm_cover_atc_inval u_cm_cover_atc_inval (
    .clk        (clk),
    .rst_n      (rst_n),
    .queue_full (queue_full),
    .any_pending(any_pending),
    .start_sweep(start_sweep)
);

bind cm_dma cm_cover_dma u_cm_cover_dma (
    .clk                 (clk),
    .rst_n               (rst_n),
    .prefetch_go         (prefetch_go),
    .prefetch_next       (prefetch_next),
    .prefetch_hold_ring_q(prefetch_hold_ring_q),
    .prefetch_page       (prefetch_page),
    .atc_dma_stop_valid  (atc_dma_stop_valid),
    .atc_dma_stop_func   (atc_dma_stop_func),
    .atc_dma_stop_page   (atc_dma_stop_page)
);

bind cm_dma_regs cm_cover_dma_regs u_cm_cover_dma_regs (
    .clk         (clk),
    .rst_n       (rst_n),
    .start_q     (start_q),
    .bad_size    (bad_size),
    .bad_base    (bad_base),
    .stop_hit    (stop_hit),
    .stop_cause  (stop_cause),
    .doorbell_bad(doorbell_bad)
);

bind cm_msix cm_cover_msix u_cm_cover_msix (
    .clk          (clk),
    .rst_n        (rst_n),
    .msix_en      (msix_en),
    .msix_fmask   (msix_fmask),
    .bus_master_en(bus_master_en),
    .event_hot    (event_hot),
    .table_mask_q (table_mask_q),
    .allow_vec    (allow_vec),
    .pending_q    (pending_q),
    .out_hot_q    (out_hot_q),
    .out_done     (out_done),
    .out_withdraw (out_withdraw)
);

bind cm_txa cm_cover_txa u_cm_cover_txa (
    .clk       (clk),
    .rst_n     (rst_n),
    .head_valid(head_valid),
    .ph_left   (u_cred_p.hdr_limit_q - u_cred_p.hdr_used_q),
    .pd_left   (u_cred_p.data_limit_q - u_cred_p.data_used_q),
    .nph_left  (u_cred_np.hdr_limit_q - u_cred_np.hdr_used_q),
    .npd_left  (u_cred_np.data_limit_q - u_cred_np.data_used_q),
    .cplh_left (u_cred_cpl.hdr_limit_q - u_cred_cpl.hdr_used_q),
    .cpld_left (u_cred_cpl.data_limit_q - u_cred_cpl.data_used_q),
    .ph_inf    (u_cred_p.hdr_inf_q),
    .pd_inf    (u_cred_p.data_inf_q),
    .nph_inf   (u_cred_np.hdr_inf_q),
    .npd_inf   (u_cred_np.data_inf_q),
    .cplh_inf  (u_cred_cpl.hdr_inf_q),
    .cpld_inf  (u_cred_cpl.data_inf_q)
);

bind cm_hrt cm_cover_hrt u_cm_cover_hrt (
    .clk     (clk),
    .rst_n   (rst_n),
    .free_any(free_any)
);

bind cm_ctl_errq cm_cover_errq u_cm_cover_errq (
    .clk       (clk),
    .rst_n     (rst_n),
    .errq_spill(errq_spill)
);
