// Ring ECC decoder

module sgi_ecc_dec
  import sgi_pkg::*;
(
    input  logic [ ECC_DATA_W-1:0] data_i,
    input  logic [ECC_CHECK_W-1:0] check_i,
    output logic [ ECC_DATA_W-1:0] data_o,
    output logic [ECC_CHECK_W-1:0] syndrome_o,
    output logic                   corrected_o,
    output logic                   uncorrectable_o
);

  logic [ECC_CHECK_W-1:0] recomputed;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ ECC_DATA_W-1:0] data_flip;
  logic [ECC_CHECK_W-1:0] check_hit;

  sgi_ecc_enc u_enc (
      .data_i (data_i),
      .check_o(recomputed)
  );

  assign syndrome = check_i ^ recomputed;

  // Match the syndrome against every data column and every check bit
  for (genvar j = 0; j < ECC_DATA_W; j++) begin : g_data
    assign data_flip[j] = (syndrome == ECC_COLUMNS[j]);
  end

  for (genvar r = 0; r < ECC_CHECK_W; r++) begin : g_check
    assign check_hit[r] = (syndrome == ECC_CHECK_W'(1 << r));
  end

  assign data_o          = data_i ^ data_flip;
  assign syndrome_o      = syndrome;
  assign corrected_o     = (data_flip != '0) || (check_hit != '0);
  assign uncorrectable_o = (syndrome != '0) && !corrected_o;

endmodule
