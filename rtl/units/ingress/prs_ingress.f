rtl/units/ingress/prs_ingress_frame.sv
rtl/units/ingress/prs_ingress.sv
