REC_FILES := rtl/cm_top_sim.f dv/tb/recovery/tb.f
REC_CHECK := python3 $(ROOT)/dv/scripts/check_entropy.py --expect recovery_expect.txt

TESTS += rec_flr_steps
rec_flr_steps.files := $(REC_FILES)
rec_flr_steps.top := tb_top
rec_flr_steps.seed := 51
rec_flr_steps.args := +TEST=flr_steps +MAX_CYCLES=400000
rec_flr_steps.post := $(REC_CHECK) --min-blocks 40

TESTS += rec_flr_steps_pf
rec_flr_steps_pf.files := $(REC_FILES)
rec_flr_steps_pf.top := tb_top
rec_flr_steps_pf.seed := 52
rec_flr_steps_pf.args := +TEST=flr_steps_pf +MAX_CYCLES=600000
rec_flr_steps_pf.post := $(REC_CHECK) --min-blocks 100

TESTS += rec_flr_refill
rec_flr_refill.files := $(REC_FILES)
rec_flr_refill.top := tb_top
rec_flr_refill.seed := 53
rec_flr_refill.args := +TEST=flr_refill +MAX_CYCLES=600000
rec_flr_refill.post := $(REC_CHECK) --min-blocks 40

# The FLR runs are compared with a run of the same seed without the FLR, made
# first in a folder of its own
REC_SHARE_ARGS := +MAX_CYCLES=400000

rec_flr_share_nf.files := $(REC_FILES)
rec_flr_share_nf.top := tb_top
rec_flr_share_nf.seed := 54
rec_flr_share_nf.random_init := cm_top
rec_flr_share_nf.args := +TEST=flr_share +NO_FLR $(REC_SHARE_ARGS)

TESTS += rec_flr_share
rec_flr_share.files := $(REC_FILES)
rec_flr_share.top := tb_top
rec_flr_share.seed := 54
rec_flr_share.random_init := cm_top
rec_flr_share.pre := $(MAKE) --no-print-directory -C $(ROOT) test-rec_flr_share_nf BUILD=$(BUILD)
rec_flr_share.args := +TEST=flr_share +BASE=../rec_flr_share_nf/deliveries.txt $(REC_SHARE_ARGS)
rec_flr_share.post := $(REC_CHECK) --min-blocks 300

rec_flr_share_pf_nf.files := $(REC_FILES)
rec_flr_share_pf_nf.top := tb_top
rec_flr_share_pf_nf.seed := 55
rec_flr_share_pf_nf.random_init := cm_top
rec_flr_share_pf_nf.args := +TEST=flr_share_pf +NO_FLR $(REC_SHARE_ARGS)

TESTS += rec_flr_share_pf
rec_flr_share_pf.files := $(REC_FILES)
rec_flr_share_pf.top := tb_top
rec_flr_share_pf.seed := 55
rec_flr_share_pf.random_init := cm_top
rec_flr_share_pf.pre := $(MAKE) --no-print-directory -C $(ROOT) test-rec_flr_share_pf_nf BUILD=$(BUILD)
rec_flr_share_pf.args := +TEST=flr_share_pf +BASE=../rec_flr_share_pf_nf/deliveries.txt $(REC_SHARE_ARGS)
rec_flr_share_pf.post := $(REC_CHECK) --min-blocks 300

TESTS += rec_reset_traffic
rec_reset_traffic.files := $(REC_FILES)
rec_reset_traffic.top := tb_top
rec_reset_traffic.seed := 56
rec_reset_traffic.random_init := cm_top
rec_reset_traffic.args := +TEST=reset_traffic +MAX_CYCLES=600000
rec_reset_traffic.post := $(REC_CHECK) --min-blocks 40

TESTS += rec_recover_rings
rec_recover_rings.files := $(REC_FILES)
rec_recover_rings.top := tb_top
rec_recover_rings.seed := 57
rec_recover_rings.args := +TEST=recover_rings +MAX_CYCLES=600000
rec_recover_rings.post := $(REC_CHECK) --min-blocks 100

TESTS += rec_zeroize_rings
rec_zeroize_rings.files := $(REC_FILES)
rec_zeroize_rings.top := tb_top
rec_zeroize_rings.seed := 58
rec_zeroize_rings.random_init := cm_top
rec_zeroize_rings.args := +TEST=zeroize_rings +MAX_CYCLES=600000
rec_zeroize_rings.post := $(REC_CHECK) --min-blocks 100

TESTS += rec_flr_wb
rec_flr_wb.files := $(REC_FILES)
rec_flr_wb.top := tb_top
rec_flr_wb.seed := 59
rec_flr_wb.args := +TEST=flr_wb +MAX_CYCLES=800000
rec_flr_wb.post := $(REC_CHECK) --min-blocks 40
