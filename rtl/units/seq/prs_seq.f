rtl/units/seq/prs_seq_crc.sv
rtl/units/seq/prs_seq_check.sv
rtl/units/seq/prs_seq_steer.sv
rtl/units/seq/prs_seq_shadow.sv
rtl/units/seq/prs_seq_repair.sv
rtl/units/seq/prs_seq_errq.sv
rtl/units/seq/prs_seq_commit.sv
rtl/units/seq/prs_seq_frames.sv
rtl/units/seq/prs_seq.sv
