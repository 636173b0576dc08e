formal/gtw_bank_xbar_props.sv
formal/gtw_wm_tracker_props.sv
formal/gtw_window_ctrl_props.sv
formal/gtw_counter_bank_props.sv
formal/gtw_ownership_props.sv
formal/gtw_conservation_props.sv
formal/gtw_side_ring_props.sv
dv/top/gtw_cover.sv
