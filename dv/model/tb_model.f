dv/model/tb_model.sv
