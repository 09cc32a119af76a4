-f rtl/common.f
-f rtl/zoom/zoom.f
-f rtl/intake/intake.f
-f rtl/fstore/fstore.f
-f rtl/window/window.f
-f rtl/sched/sched.f
-f rtl/engine/engine.f
-f rtl/detect/detect.f
-f rtl/trigger/trigger.f
-f rtl/persist/persist.f
-f rtl/dma/dma.f
-f rtl/regs/regs.f
rtl/top/hth_rtsa.sv
