// SECDED decoder

module wren_secded_dec
  import wren_pkg::*;
#(
    parameter int unsigned DataWidth = 64,
    localparam int unsigned CheckWidth = secded_checks(DataWidth),
    localparam int unsigned HammingWidth = CheckWidth - 1,
    localparam int unsigned CodeWidth = DataWidth + CheckWidth
) (
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 single_o,
    output logic                 double_o
);

  localparam int unsigned LastPosition = DataWidth + HammingWidth;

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

  logic [DataWidth-1:0] data;
  logic [HammingWidth-1:0] hamming;
  logic [HammingWidth-1:0] syndrome;
  logic odd;
  logic known_position;

  assign data = code_i[DataWidth-1:0];
  assign hamming = code_i[DataWidth+:HammingWidth];

  // Recompute each Hamming check
  for (genvar check = 0; check < HammingWidth; check++) begin : gen_syndrome
    localparam logic [DataWidth-1:0] Mask = cover_mask(check);
    assign syndrome[check] = hamming[check] ^ (^(data & Mask));
  end

  // Check overall parity
  assign odd = ^code_i;
  assign known_position = 32'(syndrome) <= LastPosition;

  // Classify the error
  assign single_o = odd && known_position;
  assign double_o = (!odd && (syndrome != '0)) || (odd && !known_position);

  // Flip the bit the syndrome names
  for (genvar i = 0; i < DataWidth; i++) begin : gen_correct
    localparam logic [HammingWidth-1:0] Position = HammingWidth'(data_position(i));
    assign data_o[i] = data[i] ^ (odd && (syndrome == Position));
  end

  // Assertions
  always_comb begin
    ExclusiveClasses : assert (!(single_o && double_o));
  end

endmodule
