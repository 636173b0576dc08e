formal/gtw_du_walk_props.sv
formal/gtw_du_divider_props.sv
formal/gtw_du_conservation_props.sv
