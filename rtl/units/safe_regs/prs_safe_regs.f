rtl/units/safe_regs/prs_safe_regs_log.sv
rtl/units/safe_regs/prs_safe_regs.sv
