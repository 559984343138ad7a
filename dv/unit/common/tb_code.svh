// EG-LDPC(255,175) code of the encoder testbenches, included in the module body

localparam INFO_W = 175;
localparam PARITY_W = 80;
localparam CODE_N = 255;

// Row 0 of the cyclic parity-check matrix, from the code's line table
localparam int COLUMNS[16] = '{0, 9, 25, 32, 46, 74, 129, 130, 141, 149, 201, 207, 211, 237, 240, 242};

// Zero syndrome under all 255 cyclic rows
function automatic bit syndrome_zero(input logic [CODE_N-1:0] word);
  for (int r = 0; r < CODE_N; r++) begin
    bit sum = 1'b0;
    for (int j = 0; j < 16; j++) sum ^= word[(COLUMNS[j]+r)%CODE_N];
    if (sum) return 1'b0;
  end
  return 1'b1;
endfunction

// Random information word
function automatic logic [INFO_W-1:0] random_info();
  logic [INFO_W-1:0] value;
  for (int w = 0; w < 6; w++) value[w*32+:32] = $urandom;
  return value;
endfunction
