dv/top/tb_ft_probe.sv
dv/top/tb_ft_event_probe.sv
dv/top/tb_ft_bind.sv
