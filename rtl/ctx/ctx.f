dh_ctx.sv
