-f rtl/prim/prs_prim.f
rtl/prs_pkg.sv
rtl/prs_twiddle_pkg.sv
-f rtl/units/ingress/prs_ingress.f
-f rtl/units/dfe/prs_dfe.f
-f rtl/units/rfft/prs_rfft.f
-f rtl/units/cube_wr/prs_cube_wr.f
-f rtl/units/dfft/prs_dfft.f
-f rtl/units/cfar/prs_cfar.f
-f rtl/units/angle/prs_angle.f
-f rtl/units/post/prs_post.f
-f rtl/units/axi/prs_axi.f
-f rtl/units/seq/prs_seq.f
-f rtl/units/safe_regs/prs_safe_regs.f
rtl/prs_top.sv
