HRT_FILES := rtl/hrt.f dv/tb/hrt/tb.f

TESTS += hrt_random
hrt_random.files := $(HRT_FILES)
hrt_random.top := tb_hrt
hrt_random.args := +TEST=random

TESTS += hrt_order
hrt_order.files := $(HRT_FILES)
hrt_order.top := tb_hrt
hrt_order.args := +TEST=order

TESTS += hrt_deadline
hrt_deadline.files := $(HRT_FILES)
hrt_deadline.top := tb_hrt
hrt_deadline.args := +TEST=deadline

TESTS += hrt_burst
hrt_burst.files := $(HRT_FILES)
hrt_burst.top := tb_hrt
hrt_burst.args := +TEST=burst

TESTS += hrt_busy
hrt_busy.files := $(HRT_FILES)
hrt_busy.top := tb_hrt
hrt_busy.args := +TEST=busy

TESTS += hrt_flr
hrt_flr.files := $(HRT_FILES)
hrt_flr.top := tb_hrt
hrt_flr.args := +TEST=flr

TESTS += hrt_reset
hrt_reset.files := $(HRT_FILES)
hrt_reset.top := tb_hrt
hrt_reset.args := +TEST=reset
hrt_reset.random_init := cm_hrt
