module prim_secded_tb (
    input  logic [  7:0] enc_data_8,
    output logic [ 12:0] enc_code_8,
    input  logic [ 12:0] dec_code_8,
    output logic [  7:0] dec_data_8,
    output logic         dec_corr_8,
    output logic         dec_uncorr_8,
    input  logic [ 15:0] enc_data_16,
    output logic [ 21:0] enc_code_16,
    input  logic [ 21:0] dec_code_16,
    output logic [ 15:0] dec_data_16,
    output logic         dec_corr_16,
    output logic         dec_uncorr_16,
    input  logic [ 31:0] enc_data_32,
    output logic [ 38:0] enc_code_32,
    input  logic [ 38:0] dec_code_32,
    output logic [ 31:0] dec_data_32,
    output logic         dec_corr_32,
    output logic         dec_uncorr_32,
    input  logic [ 53:0] enc_data_54,
    output logic [ 60:0] enc_code_54,
    input  logic [ 60:0] dec_code_54,
    output logic [ 53:0] dec_data_54,
    output logic         dec_corr_54,
    output logic         dec_uncorr_54,
    input  logic [ 63:0] enc_data_64,
    output logic [ 71:0] enc_code_64,
    input  logic [ 71:0] dec_code_64,
    output logic [ 63:0] dec_data_64,
    output logic         dec_corr_64,
    output logic         dec_uncorr_64,
    input  logic [255:0] enc_data_256,
    output logic [265:0] enc_code_256,
    input  logic [265:0] dec_code_256,
    output logic [255:0] dec_data_256,
    output logic         dec_corr_256,
    output logic         dec_uncorr_256
);

  prs_secded_enc #(
      .DATA_W(8)
  ) u_enc_8 (
      .data_in (enc_data_8),
      .code_out(enc_code_8)
  );
  prs_secded_dec #(
      .DATA_W(8)
  ) u_dec_8 (
      .code_in      (dec_code_8),
      .data_out     (dec_data_8),
      .corrected    (dec_corr_8),
      .uncorrectable(dec_uncorr_8)
  );

  prs_secded_enc #(
      .DATA_W(16)
  ) u_enc_16 (
      .data_in (enc_data_16),
      .code_out(enc_code_16)
  );
  prs_secded_dec #(
      .DATA_W(16)
  ) u_dec_16 (
      .code_in      (dec_code_16),
      .data_out     (dec_data_16),
      .corrected    (dec_corr_16),
      .uncorrectable(dec_uncorr_16)
  );

  prs_secded_enc #(
      .DATA_W(32)
  ) u_enc_32 (
      .data_in (enc_data_32),
      .code_out(enc_code_32)
  );
  prs_secded_dec #(
      .DATA_W(32)
  ) u_dec_32 (
      .code_in      (dec_code_32),
      .data_out     (dec_data_32),
      .corrected    (dec_corr_32),
      .uncorrectable(dec_uncorr_32)
  );

  prs_secded_enc #(
      .DATA_W(54)
  ) u_enc_54 (
      .data_in (enc_data_54),
      .code_out(enc_code_54)
  );
  prs_secded_dec #(
      .DATA_W(54)
  ) u_dec_54 (
      .code_in      (dec_code_54),
      .data_out     (dec_data_54),
      .corrected    (dec_corr_54),
      .uncorrectable(dec_uncorr_54)
  );

  prs_secded_enc #(
      .DATA_W(64)
  ) u_enc_64 (
      .data_in (enc_data_64),
      .code_out(enc_code_64)
  );
  prs_secded_dec #(
      .DATA_W(64)
  ) u_dec_64 (
      .code_in      (dec_code_64),
      .data_out     (dec_data_64),
      .corrected    (dec_corr_64),
      .uncorrectable(dec_uncorr_64)
  );

  prs_secded_enc #(
      .DATA_W(256)
  ) u_enc_256 (
      .data_in (enc_data_256),
      .code_out(enc_code_256)
  );
  prs_secded_dec #(
      .DATA_W(256)
  ) u_dec_256 (
      .code_in      (dec_code_256),
      .data_out     (dec_data_256),
      .corrected    (dec_corr_256),
      .uncorrectable(dec_uncorr_256)
  );

endmodule
