rtl/units/post/prs_post_cordic.sv
rtl/units/post/prs_post_div.sv
rtl/units/post/prs_post_ring.sv
rtl/units/post/prs_post.sv
