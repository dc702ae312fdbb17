// Ring ECC encoder

module sgi_ecc_enc
  import sgi_pkg::*;
(
    input  logic [ ECC_DATA_W-1:0] data_i,
    output logic [ECC_CHECK_W-1:0] check_o
);

  typedef logic [ECC_CHECK_W-1:0][ECC_DATA_W-1:0] row_masks_t;

  // Gather the data bits of each check row from the column table
  function automatic row_masks_t row_masks();
    row_masks_t masks = '0;
    for (int j = 0; j < ECC_DATA_W; j++) begin
      for (int r = 0; r < ECC_CHECK_W; r++) begin
        masks[r][j] = ECC_COLUMNS[j][r];
      end
    end
    return masks;
  endfunction

  localparam row_masks_t ROW_MASKS = row_masks();

  // XOR each row's 26 data bits
  for (genvar r = 0; r < ECC_CHECK_W; r++) begin : g_row
    assign check_o[r] = ^(data_i & ROW_MASKS[r]);
  end

endmodule
