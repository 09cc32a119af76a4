rtl/detect/hth_det_logt.sv
rtl/detect/hth_det_log.sv
rtl/detect/hth_det_decim.sv
rtl/detect/hth_det_tstore.sv
rtl/detect/hth_det_peaks.sv
rtl/detect/hth_det_pipe.sv
rtl/detect/hth_detect.sv
