ayb_regs.v
