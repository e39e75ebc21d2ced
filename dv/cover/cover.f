dv/cover/tb_cover_seq.sv
dv/cover/tb_cover_lane.sv
dv/cover/tb_cover_admit.sv
dv/cover/tb_cover_log.sv
dv/cover/tb_cover_status.sv
dv/cover/tb_cover_reset.sv
dv/cover/tb_cover_bind.sv
