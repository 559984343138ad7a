// Halfband side taps, scaled by 4096 (the centre tap is 0.5)

module cvt_hb_coef (
    input  wire       [ 2:0] index,
    output reg signed [11:0] coef
);

  // 11-tap least-squares halfband: passband 0.085, stopband from 0.415 of
  // the high rate, images and aliases below -71 dB
  always @(*) begin
    case (index)
      3'd0, 3'd5: coef = 12'sd33;
      3'd1, 3'd4: coef = -12'sd224;
      3'd2, 3'd3: coef = 12'sd1215;
      default: coef = 12'sd0;
    endcase
  end

endmodule
