formal/gtw_du_register_bank_props.sv
formal/gtw_du_ownership_props.sv
formal/gtw_du_ownership_top_props.sv
