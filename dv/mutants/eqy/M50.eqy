# Re-arm sequence: the held number is read only in the cycle after an acknowledge,
# and an acknowledge loads it in both forms. The changed line writes ack_seq_r
# alone, whose only reader is o_arm_seq, so both designs keep that output alone
# and every other output, identical in both, is cut away with its logic.
# The flip-flops start from zero, as ack_r does after reset, because the proof
# has no reset and would otherwise begin with an acknowledge pending and two
# different held numbers.

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/common/hth_ram_tp.sv gold/rtl/common/hth_sram_tp_cell.sv gold/rtl/intake/hth_intake_space.sv gold/rtl/intake/hth_intake.sv --top hth_intake
blackbox hth_ram_tp
prep -top hth_intake
delete -port hth_intake/o:* hth_intake/o:o_arm_seq %d
opt_clean -purge
setundef -zero -init

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/common/hth_ram_tp.sv gate/rtl/common/hth_sram_tp_cell.sv gate/rtl/intake/hth_intake_space.sv gate/rtl/intake/hth_intake.sv --top hth_intake
blackbox hth_ram_tp
prep -top hth_intake
delete -port hth_intake/o:* hth_intake/o:o_arm_seq %d
opt_clean -purge
setundef -zero -init

# Keep the held number, the acknowledge flags and the acknowledge itself inside
# the partition of the re-arm output, so that the proof sees the load ahead of
# the read
[match hth_intake]
gold-nomatch ack_seq_r
gate-nomatch ack_seq_r
gold-nomatch ack_r
gate-nomatch ack_r
gold-nomatch o_commit_ack
gate-nomatch o_commit_ack

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine smtbmc
timeout 600
