ade_ctl_jobq.sv
ade_ctl_ctx.sv
ade_ctl_key.sv
ade_ctl_regs.sv
ade_ctl.sv
