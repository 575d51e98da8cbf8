dv/unit/dirp/tb_pred_side.sv
dv/unit/dirp/tb_pred_parts.sv
