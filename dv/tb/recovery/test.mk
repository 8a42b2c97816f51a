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
REC_SHARE_ARGS := +MAX_CYCLES=1400000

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

TESTS += rec_flr_inflight
rec_flr_inflight.files := $(REC_FILES)
rec_flr_inflight.top := tb_top
rec_flr_inflight.seed := 60
rec_flr_inflight.args := +TEST=flr_inflight +MAX_CYCLES=1500000
rec_flr_inflight.post := $(REC_CHECK) --min-blocks 300

TESTS += rec_flr_inflight_ats
rec_flr_inflight_ats.files := $(REC_FILES)
rec_flr_inflight_ats.top := tb_top
rec_flr_inflight_ats.seed := 61
rec_flr_inflight_ats.args := +TEST=flr_inflight_ats +MAX_CYCLES=2000000
rec_flr_inflight_ats.post := $(REC_CHECK) --min-blocks 300

TESTS += rec_flr_mission
rec_flr_mission.files := $(REC_FILES)
rec_flr_mission.top := tb_top
rec_flr_mission.seed := 62
rec_flr_mission.args := +TEST=flr_mission +MAX_CYCLES=800000
rec_flr_mission.post := $(REC_CHECK) --min-blocks 40

TESTS += rec_wb_queued
rec_wb_queued.files := $(REC_FILES)
rec_wb_queued.top := tb_top
rec_wb_queued.seed := 63
rec_wb_queued.args := +TEST=wb_queued +MAX_CYCLES=800000
rec_wb_queued.post := $(REC_CHECK) --min-blocks 40

TESTS += rec_msix_early
rec_msix_early.files := $(REC_FILES)
rec_msix_early.top := tb_top
rec_msix_early.seed := 64
rec_msix_early.args := +TEST=msix_early +GRANT_AFTER=1500 +MAX_CYCLES=100000
rec_msix_early.post := $(REC_CHECK) --min-blocks 20

TESTS += rec_msix_early_late
rec_msix_early_late.files := $(REC_FILES)
rec_msix_early_late.top := tb_top
rec_msix_early_late.seed := 64
rec_msix_early_late.args := +TEST=msix_early +GRANT_AFTER=4500 +MAX_CYCLES=100000
rec_msix_early_late.post := $(REC_CHECK) --min-blocks 20

TESTS += rec_wb_stuck
rec_wb_stuck.files := $(REC_FILES)
rec_wb_stuck.top := tb_top
rec_wb_stuck.seed := 65
rec_wb_stuck.args := +TEST=wb_stuck +MAX_CYCLES=300000
rec_wb_stuck.post := $(REC_CHECK) --min-blocks 40

TESTS += rec_flr_queued_drop
rec_flr_queued_drop.files := $(REC_FILES)
rec_flr_queued_drop.top := tb_top
rec_flr_queued_drop.seed := 66
rec_flr_queued_drop.args := +TEST=flr_queued_drop +MAX_CYCLES=1500000
rec_flr_queued_drop.post := $(REC_CHECK) --min-blocks 100

TESTS += rec_flr_queued_drop_late
rec_flr_queued_drop_late.files := $(REC_FILES)
rec_flr_queued_drop_late.top := tb_top
rec_flr_queued_drop_late.seed := 67
rec_flr_queued_drop_late.args := +TEST=flr_queued_drop_late +MAX_CYCLES=1500000
rec_flr_queued_drop_late.post := $(REC_CHECK) --min-blocks 100

TESTS += rec_wb_master_off
rec_wb_master_off.files := $(REC_FILES)
rec_wb_master_off.top := tb_top
rec_wb_master_off.seed := 68
rec_wb_master_off.args := +TEST=wb_master_off +MAX_CYCLES=1500000
rec_wb_master_off.post := $(REC_CHECK) --min-blocks 40

TESTS += rec_taken_held
rec_taken_held.files := $(REC_FILES)
rec_taken_held.top := tb_top
rec_taken_held.seed := 69
rec_taken_held.args := +TEST=taken_held +MAX_CYCLES=1500000
rec_taken_held.post := $(REC_CHECK) --min-blocks 40

TESTS += rec_flr_reads_vf
rec_flr_reads_vf.files := $(REC_FILES)
rec_flr_reads_vf.top := tb_top
rec_flr_reads_vf.seed := 70
rec_flr_reads_vf.args := +TEST=flr_reads_vf +MAX_CYCLES=150000
rec_flr_reads_vf.post := $(REC_CHECK) --min-blocks 12

# Register reads deliver no entropy, so this one has no entropy check
TESTS += rec_flr_reads_reg
rec_flr_reads_reg.files := $(REC_FILES)
rec_flr_reads_reg.top := tb_top
rec_flr_reads_reg.seed := 72
rec_flr_reads_reg.args := +TEST=flr_reads_reg +MAX_CYCLES=150000

TESTS += rec_flr_reads_pf
rec_flr_reads_pf.files := $(REC_FILES)
rec_flr_reads_pf.top := tb_top
rec_flr_reads_pf.seed := 73
rec_flr_reads_pf.args := +TEST=flr_reads_pf +MAX_CYCLES=150000
rec_flr_reads_pf.post := $(REC_CHECK) --min-blocks 12

TESTS += rec_flr_reads_pf_vfs
rec_flr_reads_pf_vfs.files := $(REC_FILES)
rec_flr_reads_pf_vfs.top := tb_top
rec_flr_reads_pf_vfs.seed := 71
rec_flr_reads_pf_vfs.args := +TEST=flr_reads_pf_vfs +MAX_CYCLES=150000
rec_flr_reads_pf_vfs.post := $(REC_CHECK) --min-blocks 20
