# Re-arm sequence: the held number is read only in the cycle after an acknowledge,
# and an acknowledge loads it in both forms

[gold]
read_slang gold/rtl/pkg/hth_pkg.sv gold/rtl/common/hth_ram_tp.sv gold/rtl/common/hth_sram_tp_cell.sv gold/rtl/intake/hth_intake_space.sv gold/rtl/intake/hth_intake.sv --top hth_intake
prep -top hth_intake
memory_map

[gate]
read_slang gate/rtl/pkg/hth_pkg.sv gate/rtl/common/hth_ram_tp.sv gate/rtl/common/hth_sram_tp_cell.sv gate/rtl/intake/hth_intake_space.sv gate/rtl/intake/hth_intake.sv --top hth_intake
prep -top hth_intake
memory_map

# Keep the held number and the acknowledge flags inside the partition of the
# re-arm output, so that the proof sees the load ahead of the read
[match hth_intake]
gold-nomatch ack_seq_r
gate-nomatch ack_seq_r
gold-nomatch ack_r
gate-nomatch ack_r

# The sat strategy can pass registers whose next state differs, so use sby
[strategy sby]
use sby
depth 12
engine smtbmc
timeout 600
