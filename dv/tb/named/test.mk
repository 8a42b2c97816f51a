NAMED_FILES := rtl/cm_top_sim.f dv/tb/named/tb.f
NAMED_CHECK := python3 $(ROOT)/dv/scripts/check_entropy.py --expect named_expect.txt

TESTS += named_dr14_ded
named_dr14_ded.files := $(NAMED_FILES)
named_dr14_ded.top := tb_top
named_dr14_ded.seed := 14
named_dr14_ded.args := +TEST=dr14_ded +MAX_CYCLES=60000
named_dr14_ded.post := $(NAMED_CHECK) --min-blocks 3

TESTS += named_dr13_errq
named_dr13_errq.files := $(NAMED_FILES)
named_dr13_errq.top := tb_top
named_dr13_errq.seed := 13
named_dr13_errq.args := +TEST=dr13_errq +MAX_CYCLES=60000

TESTS += named_flr
named_flr.files := $(NAMED_FILES)
named_flr.top := tb_top
named_flr.seed := 3
named_flr.args := +TEST=flr +MAX_CYCLES=80000
named_flr.post := $(NAMED_CHECK) --min-blocks 2

TESTS += named_flr_pf
named_flr_pf.files := $(NAMED_FILES)
named_flr_pf.top := tb_top
named_flr_pf.seed := 4
named_flr_pf.args := +TEST=flr_pf +MAX_CYCLES=80000
named_flr_pf.post := $(NAMED_CHECK) --min-blocks 2

TESTS += named_dr12_poll
named_dr12_poll.files := $(NAMED_FILES)
named_dr12_poll.top := tb_top
named_dr12_poll.seed := 12
named_dr12_poll.args := +TEST=dr12_poll +MAX_CYCLES=80000
named_dr12_poll.post := $(NAMED_CHECK) --min-blocks 20

TESTS += named_dr3_last_sample
named_dr3_last_sample.files := $(NAMED_FILES)
named_dr3_last_sample.top := tb_top
named_dr3_last_sample.seed := 33
named_dr3_last_sample.args := +TEST=dr3_last_sample +MAX_CYCLES=100000
named_dr3_last_sample.post := $(NAMED_CHECK) --min-blocks 8

TESTS += named_health
named_health.files := $(NAMED_FILES)
named_health.top := tb_top
named_health.seed := 7
named_health.args := +TEST=health +MAX_CYCLES=80000
named_health.post := $(NAMED_CHECK) --min-blocks 10

TESTS += named_zeroize
named_zeroize.files := $(NAMED_FILES)
named_zeroize.top := tb_top
named_zeroize.seed := 8
named_zeroize.args := +TEST=zeroize +MAX_CYCLES=100000
named_zeroize.post := $(NAMED_CHECK) --min-blocks 10

TESTS += named_recover_reset
named_recover_reset.files := $(NAMED_FILES)
named_recover_reset.top := tb_top
named_recover_reset.seed := 9
named_recover_reset.args := +TEST=recover_reset +MAX_CYCLES=80000
named_recover_reset.post := $(NAMED_CHECK) --min-blocks 10

TESTS += named_prefix_held
named_prefix_held.files := $(NAMED_FILES)
named_prefix_held.top := tb_top
named_prefix_held.seed := 21
named_prefix_held.args := +TEST=prefix_held +MAX_CYCLES=80000
named_prefix_held.post := $(NAMED_CHECK) --min-blocks 2

TESTS += named_split_write
named_split_write.files := $(NAMED_FILES)
named_split_write.top := tb_top
named_split_write.seed := 22
named_split_write.args := +TEST=split_write +MAX_CYCLES=40000

TESTS += named_zeroize_take
named_zeroize_take.files := $(NAMED_FILES)
named_zeroize_take.top := tb_top
named_zeroize_take.seed := 23
named_zeroize_take.args := +TEST=zeroize_take +MAX_CYCLES=2000000
named_zeroize_take.post := $(NAMED_CHECK) --min-blocks 20

TESTS += named_kat_drain
named_kat_drain.files := $(NAMED_FILES)
named_kat_drain.top := tb_top
named_kat_drain.seed := 24
named_kat_drain.args := +TEST=kat_drain +MAX_CYCLES=60000
named_kat_drain.post := $(NAMED_CHECK) --min-blocks 2
