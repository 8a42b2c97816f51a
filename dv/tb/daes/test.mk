DAES_FILES := rtl/drbg/daes.f dv/tb/daes/tb.f
DAES_VECTORS := python3 $(ROOT)/dv/tb/daes/gen_vectors.py .

TESTS += daes_fips
daes_fips.files := $(DAES_FILES)
daes_fips.top := tb_daes
daes_fips.args := +TEST=fips
daes_fips.pre := python3 $(ROOT)/dv/scripts/gen_drbg_kat.py --check

TESTS += daes_random
daes_random.files := $(DAES_FILES)
daes_random.top := tb_daes
daes_random.args := +TEST=random
daes_random.pre := $(DAES_VECTORS) --count 4000 --seed 21
