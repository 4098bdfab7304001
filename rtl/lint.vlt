`verilator_config

// shared constants that some builds leave unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bnc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/front/bnc_front_pkg.sv"

// the occupancy output of a FIFO is optional
lint_off -rule PINCONNECTEMPTY -file "*rtl/front/*" -match "*'o_count'*"

// the comparison is constant only for some FIFO depths
lint_off -rule CMPCONST -file "*rtl/lib/bnc_fifo.sv"

// a pass follows the ring slots from its start record, so the record's symbol index is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_detect_pass.sv" -match "*'i_start_rd_data'*"

// the detector takes only the frame fields it needs from the event and no queue count
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_detect_frames.sv"

// a macro tile can be wider than the array it holds, and its spare output bits are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bnc_ram_1*_macros.sv" -match "*'selected_line'*"

// estimator block tags travel whole through a lane and each stage reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/bnc_chest_layers.sv" -match "*'read_tag_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/bnc_chest_layers.sv" -match "*'out_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/bnc_chest_lane.sv" -match "*'stream_interval_r'*"

// antenna 0's zero writes clear the noise bank, so lane 1's zero flag is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/bnc_chest.sv" -match "*'wr_zero'*"

// the last Horner step of the bridge hands its step fraction on to nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/bnc_chest_bridge.sv" -match "*'step_t'*"

// a request for macros has no effect on the behavioural build
lint_off -rule UNUSEDPARAM -file "*rtl/lib/bnc_ram_1r1w.sv" -match "*'ALWAYS_MACROS'*"
