# FORMAL PROOFS
# One SymbiYosys job per .sby file, each a target of its own, so that the jobs
# run side by side in make's job slots. A proof passes only when sby reports
# PASS, so a failed, undecided or timed-out proof fails the target.
SBY := sby
FORMAL_PROOFS := fifo_order pmux_whole arb_fair pool_take errq_kept txa_order
FORMAL_PROOFS += hrt_once
FORMAL_PROOFS += drsp_whole dseed_limits
FORMAL_BUILD = $(BUILD)/formal

# REDUCED SIZES
# A proof at reduced sizes reads a copy of rtl whose shared sizes are set
# to the values given here. A size is a localparam or a macro of the shared
# includes. Each value is checked in the copy, so a size that was renamed or
# moved fails the proof instead of leaving it at full size.
FORMAL_SIZE_hrt_once := CM_HRT_ENTRIES=4 CM_HRT_DEADLINE=16
FORMAL_SIZE_dseed_limits := CM_DRBG_NFUNC=5 CM_DRBG_NINST=6 CM_DRBG_KAT_INST=5 CM_DRBG_TIMEOUT_W=3
FORMAL_SIZE_INCLUDES := cm_defs.vh cm_drbg_defs.vh cm_drbg_widths.vh

# $(1) proof, $(2) its copy of rtl
define formal_resize
true $(foreach size,$(FORMAL_SIZE_$(1)),&& \
  sed -i -e 's/^localparam $(word 1,$(subst =, ,$(size))) = [0-9]*;/localparam $(subst =, = ,$(size));/' \
    -e 's/^`define $(word 1,$(subst =, ,$(size))) [0-9]*/`define $(subst =, ,$(size))/' \
    $(addprefix $(2)/include/,$(FORMAL_SIZE_INCLUDES)) && \
  grep -q -e '^localparam $(subst =, = ,$(size));' -e '^`define $(subst =, ,$(size))\b' \
    $(addprefix $(2)/include/,$(FORMAL_SIZE_INCLUDES)) || \
  (echo "formal: size $(size) does not apply"; exit 1))
endef

.PHONY: formal formal-faults

formal: $(addprefix formal-,$(FORMAL_PROOFS))

formal-%: dv/formal/%.sby
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*-rtl && cp -r rtl $(FORMAL_BUILD)/$*-rtl
	@$(call formal_resize,$*,$(FORMAL_BUILD)/$*-rtl)
	@sed 's#^\.\./\.\./rtl/#$(FORMAL_BUILD)/$*-rtl/#' dv/formal/$*.sby >$(FORMAL_BUILD)/$*.sby
	@cd dv/formal && if $(SBY) -f -d $(FORMAL_BUILD)/$* $(FORMAL_BUILD)/$*.sby >$(FORMAL_BUILD)/$*.log 2>&1; \
	  then grep -h 'summary: Elapsed clock\|DONE' $(FORMAL_BUILD)/$*.log | sed 's/^SBY [0-9:]* //'; \
	  else tail -n 20 $(FORMAL_BUILD)/$*.log; echo "formal: $* did not pass"; exit 1; fi

# FAULTS
# Each proof must fail on a copy of the RTL with one deliberate fault. A fault
# names a file under rtl and a sed expression for it, and the copy is made in
# the build folder.
FAULT_fifo_order := lib/cm_fifo.v s/do_push = push && !full;/do_push = push;/
FAULT_pmux_whole := txa/cm_txa_pmux.v s/select = locked_q ? lock_index_q : pick;/select = pick;/
FAULT_arb_fair := txa/cm_txa_arb.v s/rr_q <= grant_port;/rr_q <= rr_q;/
FAULT_pool_take := pool/cm_pool_take.v s/(level_s2 < {6.d0, words_s2}) ? level_s2\[CM_TAKE_W-1:0\] : //
FAULT_errq_kept := ctl/cm_ctl_errq.v s/pend_set\[pend_row\*CM_NERR_TYPES+{3.b000, cand_type}\] = 1.b1;/pend_set = pend_set;/
FAULT_txa_order := txa/cm_txa.v s/posted_done = posted_ahead\[SNAP_W-1\] ||/posted_done = 1 ||/
FAULT_hrt_once := hrt/cm_hrt_entries.v s/valid_q *<= (valid_q \& ~freed) | taken;/valid_q <= valid_q | taken;/
FAULT_drsp_whole := drbg/cm_drsp_fifo.v s/discard_q\[e\] <= 1.b1;/discard_q[e] <= discard_q[e];/
FAULT_dseed_limits := drbg/cm_dseed.v s/(answered || expired) ? ST_FREE : ST_DRAINING;/ST_FREE;/

formal-faults: $(addprefix formal-fault-,$(FORMAL_PROOFS))

formal-fault-%: dv/formal/%.sby
	@rm -rf $(FORMAL_BUILD)/fault-$* && mkdir -p $(FORMAL_BUILD)/fault-$*
	@cp -r rtl $(FORMAL_BUILD)/fault-$*/rtl
	@$(call formal_resize,$*,$(FORMAL_BUILD)/fault-$*/rtl)
	@sed -i '$(wordlist 2,$(words $(FAULT_$*)),$(FAULT_$*))' $(FORMAL_BUILD)/fault-$*/rtl/$(word 1,$(FAULT_$*))
	@! cmp -s rtl/$(word 1,$(FAULT_$*)) $(FORMAL_BUILD)/fault-$*/rtl/$(word 1,$(FAULT_$*)) || \
	  (echo "formal: fault for $* does not apply"; exit 1)
	@sed 's#^\.\./\.\./rtl/#$(FORMAL_BUILD)/fault-$*/rtl/#' dv/formal/$*.sby >$(FORMAL_BUILD)/fault-$*/job.sby
	@cd dv/formal && $(SBY) -f -d $(FORMAL_BUILD)/fault-$*/run $(FORMAL_BUILD)/fault-$*/job.sby \
	  >$(FORMAL_BUILD)/fault-$*/run.log 2>&1; rc=$$?; \
	  grep -h 'failed assertion' $(FORMAL_BUILD)/fault-$*/run.log | sed 's/^SBY [0-9:]* //'; \
	  if [ $$rc -eq 2 ]; then echo "formal: $* fails on its fault, as it must"; \
	  else echo "formal: $* did not fail on its fault (sby exit $$rc)"; exit 1; fi

# TRANSLATION CACHE AND CONDITIONER
# The clear proof is bounded and takes about ten minutes, so it runs on its
# own (make formal-atc_clear) and only its fault run is part of formal-faults.
FORMAL_MORE := atc_drain cnd_block0

formal: $(addprefix formal-,$(FORMAL_MORE))

formal-faults: $(addprefix formal-fault-,$(FORMAL_MORE) atc_clear)

# A fault in the cache shows only after a translation is installed and used,
# deeper than the induction depth, so these two fault runs are bounded checks
# with abc bmc3 to the depth named here. smtbmc takes minutes to write a
# trace of this unit, longer than the job's timeout. The runs drop the helper
# assertions (named *_inv_*), so the failure comes from a port property. The
# faults of the response unit and the seed fetch also show deeper than their
# induction depth and are run the same way.
FAULT_BMC := atc_drain atc_clear drsp_whole dseed_limits
FAULT_DEPTH_atc_drain := 16
FAULT_DEPTH_atc_clear := 16
FAULT_DEPTH_drsp_whole := 12
FAULT_DEPTH_dseed_limits := 12
FAULT_atc_drain := atc/cm_atc_inval.v s/drain_gap = oldest - record_q;/drain_gap = oldest - record_q + 1;/
FAULT_atc_clear := atc/cm_atc_slots.v s/if ((send_vec\[s\] || wait_vec\[s\]) && overlap\[s\]) begin/if (send_vec[s] \&\& overlap[s]) begin/
FAULT_cnd_block0 := cnd/cm_cnd_pick.v s/ & ~b0_busy))/))/

$(addprefix formal-fault-,$(FAULT_BMC)): formal-fault-%: dv/formal/%.sby
	@rm -rf $(FORMAL_BUILD)/fault-$* && mkdir -p $(FORMAL_BUILD)/fault-$*
	@cp -r rtl $(FORMAL_BUILD)/fault-$*/rtl
	@$(call formal_resize,$*,$(FORMAL_BUILD)/fault-$*/rtl)
	@sed -i '$(wordlist 2,$(words $(FAULT_$*)),$(FAULT_$*))' $(FORMAL_BUILD)/fault-$*/rtl/$(word 1,$(FAULT_$*))
	@! cmp -s rtl/$(word 1,$(FAULT_$*)) $(FORMAL_BUILD)/fault-$*/rtl/$(word 1,$(FAULT_$*)) || \
	  (echo "formal: fault for $* does not apply"; exit 1)
	@sed -e 's#^\.\./\.\./rtl/#$(FORMAL_BUILD)/fault-$*/rtl/#' -e 's/^mode prove/mode bmc\nvcd off/' -e 's/^smtbmc .*/abc bmc3/' \
	  -e 's/^depth .*/depth $(FAULT_DEPTH_$*)/' -e 's/^prep -top .*/&\nchformal -assert -remove c:*_inv_*/' dv/formal/$*.sby >$(FORMAL_BUILD)/fault-$*/job.sby
	@cd dv/formal && $(SBY) -f -d $(FORMAL_BUILD)/fault-$*/run $(FORMAL_BUILD)/fault-$*/job.sby \
	  >$(FORMAL_BUILD)/fault-$*/run.log 2>&1; rc=$$?; \
	  grep -h 'failed assertion' $(FORMAL_BUILD)/fault-$*/run.log | sed 's/^SBY [0-9:]* //'; \
	  if [ $$rc -eq 2 ]; then echo "formal: $* fails on its fault, as it must"; \
	  else echo "formal: $* did not fail on its fault (sby exit $$rc)"; exit 1; fi
