CND_FILES := rtl/cnd.f dv/tb/cnd/tb.f
CND_VECTORS := python3 $(ROOT)/dv/tb/cnd/gen_vectors.py .

TESTS += cnd_random
cnd_random.files := $(CND_FILES)
cnd_random.top := tb_cnd
cnd_random.args := +TEST=random
cnd_random.pre := $(CND_VECTORS) --count 240 --seed 11

TESTS += cnd_backlog
cnd_backlog.files := $(CND_FILES)
cnd_backlog.top := tb_cnd
cnd_backlog.args := +TEST=backlog
cnd_backlog.pre := $(CND_VECTORS) --count 200 --seed 12

TESTS += cnd_stall
cnd_stall.files := $(CND_FILES)
cnd_stall.top := tb_cnd
cnd_stall.args := +TEST=stall +WATCHDOG=1500000
cnd_stall.pre := $(CND_VECTORS) --count 160 --seed 13

TESTS += cnd_quar
cnd_quar.files := $(CND_FILES)
cnd_quar.top := tb_cnd
cnd_quar.args := +TEST=quar
cnd_quar.pre := $(CND_VECTORS) --count 240 --seed 14

TESTS += cnd_rate
cnd_rate.files := $(CND_FILES)
cnd_rate.top := tb_cnd
cnd_rate.args := +TEST=rate
cnd_rate.pre := $(CND_VECTORS) --count 200 --seed 15

TESTS += cnd_kat
cnd_kat.files := $(CND_FILES)
cnd_kat.top := tb_cnd
cnd_kat.args := +TEST=kat
cnd_kat.pre := $(CND_VECTORS) --count 160 --seed 16

TESTS += cnd_kat_fail
cnd_kat_fail.files := $(CND_FILES)
cnd_kat_fail.top := tb_cnd
cnd_kat_fail.args := +TEST=kat_fail
cnd_kat_fail.pre := $(CND_VECTORS) --count 160 --seed 17

TESTS += cnd_reset
cnd_reset.files := $(CND_FILES)
cnd_reset.top := tb_cnd
cnd_reset.args := +TEST=reset
cnd_reset.pre := $(CND_VECTORS) --count 160 --seed 18
cnd_reset.random_init := cm_cnd
