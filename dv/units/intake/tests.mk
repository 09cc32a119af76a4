TESTS += in_frames
in_frames_TOP   := tb_intake
in_frames_FILES := -f rtl/common.f -f rtl/intake/intake.f dv/units/intake/tb_intake.sv
in_frames_SEED  := 1
in_frames_DUT   := hth_intake

TESTS += in_frames_s2
in_frames_s2_TOP   := tb_intake
in_frames_s2_FILES := -f rtl/common.f -f rtl/intake/intake.f dv/units/intake/tb_intake.sv
in_frames_s2_SEED  := 2
in_frames_s2_DUT   := hth_intake

# Full-rate samples on a partition as large as the frame
TESTS += in_frames_full_rate
in_frames_full_rate_TOP   := tb_intake
in_frames_full_rate_FILES := -f rtl/common.f -f rtl/intake/intake.f dv/units/intake/tb_intake.sv
in_frames_full_rate_SEED  := 3
in_frames_full_rate_DUT   := hth_intake
in_frames_full_rate_ARGS  := +full_rate=1

# Frames of 8192 points, commits to and from them, and their holds
TESTS += in_frames_8192
in_frames_8192_TOP   := tb_intake
in_frames_8192_FILES := -f rtl/common.f -f rtl/intake/intake.f dv/units/intake/tb_intake.sv
in_frames_8192_SEED  := 4
in_frames_8192_DUT   := hth_intake
in_frames_8192_ARGS  := +n8192=1

# Trace restarts: a restart whose frame is dropped with the samples, restarts across raw
# frames, and commits of AVG_SHIFT in block averaging
TESTS += in_restart_drop
in_restart_drop_TOP   := tb_intake
in_restart_drop_FILES := -f rtl/common.f -f rtl/intake/intake.f dv/units/intake/tb_intake.sv
in_restart_drop_SEED  := 5
in_restart_drop_DUT   := hth_intake
in_restart_drop_ARGS  := +restart=drop

TESTS += in_restart_raw
in_restart_raw_TOP   := tb_intake
in_restart_raw_FILES := -f rtl/common.f -f rtl/intake/intake.f dv/units/intake/tb_intake.sv
in_restart_raw_SEED  := 6
in_restart_raw_DUT   := hth_intake
in_restart_raw_ARGS  := +restart=raw

TESTS += in_restart_avg
in_restart_avg_TOP   := tb_intake
in_restart_avg_FILES := -f rtl/common.f -f rtl/intake/intake.f dv/units/intake/tb_intake.sv
in_restart_avg_SEED  := 7
in_restart_avg_DUT   := hth_intake
in_restart_avg_ARGS  := +restart=avg
