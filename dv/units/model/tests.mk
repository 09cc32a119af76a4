# Reference model self-test

TESTS += model_selftest
model_selftest_TOP   := tb_model
model_selftest_FILES := dv/model/tb_model.sv
model_selftest_C     := dv/model/hth_model.c dv/model/hth_model_selftest.c
model_selftest_SEED  := 1
model_selftest_DUT   :=
model_selftest_ARGS  := +checks=properties

TESTS += model_sqnr
model_sqnr_TOP   := tb_model
model_sqnr_FILES := dv/model/tb_model.sv
model_sqnr_C     := dv/model/hth_model.c dv/model/hth_model_selftest.c
model_sqnr_SEED  := 1
model_sqnr_DUT   :=
model_sqnr_ARGS  := +checks=sqnr +cases=dv/tests/cases

TESTS += model_adm_check
model_adm_check_TOP   := tb_model
model_adm_check_FILES := dv/model/tb_model.sv
model_adm_check_C     := dv/model/hth_model.c dv/model/hth_model_selftest.c
model_adm_check_SEED  := 1
model_adm_check_DUT   :=
model_adm_check_ARGS  := +checks=admission +build=$(BUILD)/test/adm_check
