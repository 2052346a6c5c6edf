# kudu_iq_detector at DATA_W = 18 against kudu::Detector.
TESTS += tb_iq_detector
tb_iq_detector_TOP := kudu_iq_detector
tb_iq_detector_RTL := rtl/kudu_pkg.sv rtl/kudu_iq_detector.sv
tb_iq_detector_CPP := tb/unit/detector/tb_iq_detector.cpp tb/model/kudu_model.cpp
tb_iq_detector_VFLAGS := -GDATA_W=18
RUNS += unit_detector
unit_detector_DEPS = $(BIN_tb_iq_detector)
unit_detector_CMD = $(BIN_tb_iq_detector) $(VRUN_ARGS) +verilator+seed+17
