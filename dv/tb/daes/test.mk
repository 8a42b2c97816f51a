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

# The self-test against stand-ins for its neighbours, with the real AES
# pipeline for the raw block
DKAT_FILES := rtl/drbg/daes.f rtl/drbg/dkat.f dv/tb/daes/tb_dkat.f
DKAT_VECTORS := python3 $(ROOT)/dv/tb/daes/gen_dkat.py .

TESTS += dkat_pass
dkat_pass.files := $(DKAT_FILES)
dkat_pass.top := tb_dkat
dkat_pass.args := +TEST=pass
dkat_pass.pre := $(DKAT_VECTORS)

TESTS += dkat_raw
dkat_raw.files := $(DKAT_FILES)
dkat_raw.top := tb_dkat
dkat_raw.args := +TEST=raw
dkat_raw.pre := $(DKAT_VECTORS)

TESTS += dkat_block
dkat_block.files := $(DKAT_FILES)
dkat_block.top := tb_dkat
dkat_block.args := +TEST=block
dkat_block.pre := $(DKAT_VECTORS)

TESTS += dkat_hang
dkat_hang.files := $(DKAT_FILES)
dkat_hang.top := tb_dkat
dkat_hang.args := +TEST=hang
dkat_hang.pre := $(DKAT_VECTORS)

TESTS += dkat_seed
dkat_seed.files := $(DKAT_FILES)
dkat_seed.top := tb_dkat
dkat_seed.args := +TEST=seed
dkat_seed.pre := $(DKAT_VECTORS)
