// SECDED encoder

module wren_secded_enc
  import wren_pkg::*;
#(
    parameter int unsigned DataWidth = 64,
    localparam int unsigned CheckWidth = secded_checks(DataWidth),
    localparam int unsigned HammingWidth = CheckWidth - 1,
    localparam int unsigned CodeWidth = DataWidth + CheckWidth
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  // Hamming position of a data bit, skipping the powers of two
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    int unsigned seen;
    position = 2;
    seen = 0;
    while (seen <= index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        seen++;
      end
    end
    return position;
  endfunction

  // Data bits covered by one Hamming check
  function automatic logic [DataWidth-1:0] cover_mask(int unsigned check);
    logic [DataWidth-1:0] mask;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      mask[i] = 1'((data_position(i) >> check) & 1);
    end
    return mask;
  endfunction

  logic [HammingWidth-1:0] hamming;

  // Compute each Hamming check
  for (genvar check = 0; check < HammingWidth; check++) begin : gen_check
    localparam logic [DataWidth-1:0] Mask = cover_mask(check);
    assign hamming[check] = ^(data_i & Mask);
  end

  // Add overall parity
  assign code_o = {^{hamming, data_i}, hamming, data_i};

endmodule
