ATC_FILES := rtl/atc.f dv/tb/atc/tb.f

TESTS += atc_regs
atc_regs.files := $(ATC_FILES)
atc_regs.top := tb_atc
atc_regs.args := +TEST=regs

TESTS += atc_p1
atc_p1.files := $(ATC_FILES)
atc_p1.top := tb_atc
atc_p1.args := +TEST=p1

TESTS += atc_p2
atc_p2.files := $(ATC_FILES)
atc_p2.top := tb_atc
atc_p2.args := +TEST=p2

TESTS += atc_late
atc_late.files := $(ATC_FILES)
atc_late.top := tb_atc
atc_late.args := +TEST=late

TESTS += atc_fault
atc_fault.files := $(ATC_FILES)
atc_fault.top := tb_atc
atc_fault.args := +TEST=fault

TESTS += atc_sweep
atc_sweep.files := $(ATC_FILES)
atc_sweep.top := tb_atc
atc_sweep.args := +TEST=sweep

TESTS += atc_flr
atc_flr.files := $(ATC_FILES)
atc_flr.top := tb_atc
atc_flr.args := +TEST=flr

TESTS += atc_ats
atc_ats.files := $(ATC_FILES)
atc_ats.top := tb_atc
atc_ats.args := +TEST=ats

TESTS += atc_dr10
atc_dr10.files := $(ATC_FILES)
atc_dr10.top := tb_atc
atc_dr10.args := +TEST=dr10 +CYCLES=60000

TESTS += atc_random_1
atc_random_1.files := $(ATC_FILES)
atc_random_1.top := tb_atc
atc_random_1.seed := 1
atc_random_1.args := +TEST=random +CYCLES=200000

TESTS += atc_random_2
atc_random_2.files := $(ATC_FILES)
atc_random_2.top := tb_atc
atc_random_2.seed := 2
atc_random_2.args := +TEST=random +CYCLES=200000

TESTS += atc_random_3
atc_random_3.files := $(ATC_FILES)
atc_random_3.top := tb_atc
atc_random_3.seed := 3
atc_random_3.args := +TEST=random +CYCLES=200000

TESTS += atc_random_reset_4
atc_random_reset_4.files := $(ATC_FILES)
atc_random_reset_4.top := tb_atc
atc_random_reset_4.seed := 4
atc_random_reset_4.args := +TEST=random_reset +CYCLES=200000

TESTS += atc_random_reset_5
atc_random_reset_5.files := $(ATC_FILES)
atc_random_reset_5.top := tb_atc
atc_random_reset_5.seed := 5
atc_random_reset_5.args := +TEST=random_reset +CYCLES=200000

TESTS += atc_sweep_fault
atc_sweep_fault.files := $(ATC_FILES)
atc_sweep_fault.top := tb_atc
atc_sweep_fault.args := +TEST=sweep_fault

TESTS += atc_withdraw
atc_withdraw.files := $(ATC_FILES)
atc_withdraw.top := tb_atc
atc_withdraw.args := +TEST=withdraw
