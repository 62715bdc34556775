-f rtl/spt_models.f
dv/gate/tb_gate_reset.sv
