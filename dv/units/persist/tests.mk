TESTS += persist_directed
persist_directed_TOP   := tb_persist
persist_directed_FILES := -f rtl/common.f -f rtl/persist/persist.f dv/units/persist/tb_persist.sv
persist_directed_SEED  := 1
persist_directed_DUT   := hth_persist
persist_directed_ARGS  := +case=directed

# Geometry changes that reach the unit while its pages are being cleared
TESTS += persist_geom_clear
persist_geom_clear_TOP   := tb_persist
persist_geom_clear_FILES := $(persist_directed_FILES)
persist_geom_clear_SEED  := 5
persist_geom_clear_DUT   := hth_persist
persist_geom_clear_ARGS  := +case=geom_clear

TESTS += persist_random
persist_random_TOP   := tb_persist
persist_random_FILES := $(persist_directed_FILES)
persist_random_SEED  := 2
persist_random_DUT   := hth_persist
persist_random_ARGS  := +case=random

TESTS += persist_rate
persist_rate_TOP   := tb_persist
persist_rate_FILES := $(persist_directed_FILES)
persist_rate_SEED  := 3
persist_rate_DUT   := hth_persist
persist_rate_ARGS  := +case=rate

TESTS += persist_cap
persist_cap_TOP   := tb_persist
persist_cap_FILES := $(persist_directed_FILES)
persist_cap_SEED  := 4
persist_cap_DUT   := hth_persist
persist_cap_ARGS  := +case=cap
