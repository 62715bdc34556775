-f dv/tb/tb_top.f
dv/gate/spt_gate_twin.sv
