TXA_FILES := rtl/txa.f dv/tb/txa/tb.f

TESTS += txa_random
txa_random.files := $(TXA_FILES)
txa_random.top := tb_txa
txa_random.args := +TEST=random +CYCLES=30000

TESTS += txa_tight
txa_tight.files := $(TXA_FILES)
txa_tight.top := tb_txa
txa_tight.args := +TEST=tight +CYCLES=20000

TESTS += txa_expired
txa_expired.files := $(TXA_FILES)
txa_expired.top := tb_txa
txa_expired.args := +TEST=expired +CYCLES=20000

TESTS += txa_stream
txa_stream.files := $(TXA_FILES)
txa_stream.top := tb_txa
txa_stream.args := +TEST=stream +CYCLES=5000

TESTS += txa_reset
txa_reset.files := $(TXA_FILES)
txa_reset.top := tb_txa
txa_reset.args := +TEST=reset +CYCLES=20000
txa_reset.random_init := cm_txa

PMUX_FILES := rtl/txa.f dv/tb/txa/pmux.f

TESTS += pmux_random
pmux_random.files := $(PMUX_FILES)
pmux_random.top := tb_txa_pmux
pmux_random.args := +TEST=random

TESTS += pmux_busy
pmux_busy.files := $(PMUX_FILES)
pmux_busy.top := tb_txa_pmux
pmux_busy.args := +TEST=busy

TESTS += pmux_withdraw
pmux_withdraw.files := $(PMUX_FILES)
pmux_withdraw.top := tb_txa_pmux
pmux_withdraw.args := +TEST=withdraw

TESTS += txa_withdraw
txa_withdraw.files := $(TXA_FILES)
txa_withdraw.top := tb_txa
txa_withdraw.args := +TEST=withdraw +CYCLES=20000

TESTS += txa_kill
txa_kill.files := $(TXA_FILES)
txa_kill.top := tb_txa
txa_kill.args := +TEST=kill +CYCLES=30000

TESTS += txa_flr_cpl
txa_flr_cpl.files := $(TXA_FILES)
txa_flr_cpl.top := tb_txa
txa_flr_cpl.args := +TEST=flr_cpl +CYCLES=30000
