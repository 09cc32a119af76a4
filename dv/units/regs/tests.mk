# Register unit tests of admission, draining and reset
TESTS += regs_adm
regs_adm_TOP   := tb_regs_adm
regs_adm_FILES := -f rtl/common.f -f rtl/regs/regs.f dv/units/regs/tb_regs_adm.sv
regs_adm_SEED  := 1
regs_adm_DUT   := hth_regs

TESTS += regs_adm_s2
regs_adm_s2_TOP   := tb_regs_adm
regs_adm_s2_FILES := -f rtl/common.f -f rtl/regs/regs.f dv/units/regs/tb_regs_adm.sv
regs_adm_s2_SEED  := 2
regs_adm_s2_DUT   := hth_regs

TESTS += regs_adm_s3
regs_adm_s3_TOP   := tb_regs_adm
regs_adm_s3_FILES := -f rtl/common.f -f rtl/regs/regs.f dv/units/regs/tb_regs_adm.sv
regs_adm_s3_SEED  := 3
regs_adm_s3_DUT   := hth_regs

# Register unit test of the histogram registers, checks, commit hold, take pulse and events
TESTS += regs_hist
regs_hist_TOP   := tb_regs_hist
regs_hist_FILES := -f rtl/common.f -f rtl/regs/regs.f dv/units/regs/tb_regs_hist.sv
regs_hist_SEED  := 1
regs_hist_DUT   := hth_regs

# Search of the admission rules for a refusal by the beats limit or the queue bound alone
TESTS += regs_adm_search
regs_adm_search_TOP   := tb_regs_adm
regs_adm_search_FILES := -f rtl/common.f -f rtl/regs/regs.f dv/units/regs/tb_regs_adm.sv
regs_adm_search_SEED  := 1
regs_adm_search_DUT   := hth_regs
regs_adm_search_ARGS  := +search=200000

# Raw unload tables of the package against the queue model of every record kind
TESTS += regs_unload_tables
regs_unload_tables_TOP   := tb_unload_tables
regs_unload_tables_FILES := -f rtl/common.f dv/units/regs/tb_unload_tables.sv
regs_unload_tables_SEED  := 1
