rtl/kudu_pkg.sv
rtl/kudu_round_sat.sv
rtl/kudu_mul.sv
rtl/kudu_cmul.sv
rtl/kudu_sync.sv
rtl/kudu_storage.sv
rtl/kudu_fifo.sv
rtl/kudu_sample_timer.sv
rtl/kudu_iq_detector.sv
rtl/kudu_ctrl_path.sv
rtl/kudu_detuning.sv
rtl/kudu_pole.sv
rtl/kudu_emulator.sv
rtl/kudu_monitor.sv
rtl/kudu_axi_master.sv
rtl/kudu_desc_fetch.sv
rtl/kudu_prefetch.sv
rtl/kudu_capture.sv
rtl/kudu_sequencer.sv
rtl/kudu_llrf.sv
