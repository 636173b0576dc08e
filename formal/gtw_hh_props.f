formal/gtw_bank_xbar_props.sv
formal/gtw_wm_tracker_props.sv
formal/gtw_window_ctrl_props.sv
formal/gtw_hh_reporter_props.sv
formal/gtw_hh_conservation_props.sv
formal/gtw_hh_sketch_bank_props.sv
