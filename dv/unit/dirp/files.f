dv/unit/dirp/tb_pred_side.sv
