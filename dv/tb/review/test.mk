REVIEW_FILES := rtl/cm_top_sim.f dv/tb/review/tb.f

TESTS += review_zero_race
review_zero_race.files := $(REVIEW_FILES)
review_zero_race.top := tb_review
review_zero_race.args := +TEST=zero_race +MAX_CYCLES=400000

TESTS += review_flr_race
review_flr_race.files := $(REVIEW_FILES)
review_flr_race.top := tb_review
review_flr_race.args := +TEST=flr_race +MAX_CYCLES=400000

TESTS += review_expired_order
review_expired_order.files := $(REVIEW_FILES)
review_expired_order.top := tb_review
review_expired_order.args := +TEST=expired_order +MAX_CYCLES=200000

TESTS += review_lengths
review_lengths.files := $(REVIEW_FILES)
review_lengths.top := tb_review
review_lengths.args := +TEST=lengths +MAX_CYCLES=400000

TESTS += review_burst
review_burst.files := $(REVIEW_FILES)
review_burst.top := tb_review
review_burst.args := +TEST=burst +MAX_CYCLES=200000

TESTS += review_cfg
review_cfg.files := $(REVIEW_FILES)
review_cfg.top := tb_review
review_cfg.args := +TEST=cfg +MAX_CYCLES=20000
