formal/gtw_bank_xbar_props.sv
formal/gtw_wm_tracker_props.sv
formal/gtw_window_ctrl_props.sv
