`verilator_config

// shared constants that some builds leave unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bnc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/front/bnc_front_pkg.sv"

// the occupancy output of a FIFO is optional
lint_off -rule PINCONNECTEMPTY -file "*rtl/front/*" -match "*'o_count'*"

// the comparison is constant only for some FIFO depths
lint_off -rule CMPCONST -file "*rtl/lib/bnc_fifo.sv"

// remapper and soft store are not built yet; their ports are final
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_remapper.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_soft_store.sv"

// extra passes are not built yet, so the detector ignores their ports and never reads back
// the owner map and codeword starts
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_detector.sv" -match "*'i_soft_rd_data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_detector.sv" -match "*'i_pass*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_detector.sv" -match "*'i_cw_soft'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_owner_map.sv" -match "*'read_data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_cw_start.sv"

// the detector takes only the frame fields it needs from the event and no queue count
lint_off -rule UNUSEDSIGNAL -file "*rtl/detect/bnc_detect_frames.sv"


// estimator block tags travel whole through a lane and each stage reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/bnc_chest_layers.sv" -match "*'read_tag_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/bnc_chest_layers.sv" -match "*'out_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/bnc_chest_lane.sv" -match "*'stream_interval_r'*"

// the last Horner step of the bridge hands its step fraction on to nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/bnc_chest_bridge.sv" -match "*'step_t'*"
