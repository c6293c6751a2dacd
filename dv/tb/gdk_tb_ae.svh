typedef struct {
  int conv_weight[8][3][3][3];  // K[f][k][i][j]
  int conv_bias[8];
  int dense_weight[16][32];  // V[n][o]
  int dense_bias[16];
} gdk_tb_ae_weights_t;

// Autoencoder network of one module, in exact integer arithmetic
class gdk_tb_ae;

  localparam int Cells = 48;
  localparam int Side = 4;
  localparam int Filters = 8;
  localparam int Channels = 3;
  localparam int Kernel = 3;
  localparam int Outputs = 32;
  localparam int Latents = 16;
  localparam int FieldBits = 13;

  // PIXELS
  static function void pixels(bit [6:0] code[Cells], bit [Cells-1:0] mask, output int value[Cells]);
    foreach (value[c]) value[c] = mask[c] ? 0 : int'(code[c]);
  endfunction

  // Rows and columns of 4 are the padding
  static function int pixel(int value[Cells], int k, int y, int x);
    if (y >= Side || x >= Side) return 0;
    return value[Side*Side*k+Side*y+x];
  endfunction

  // CONVOLUTION
  static function void convolution(bit [6:0] code[Cells], bit [Cells-1:0] mask,
                                   gdk_tb_ae_weights_t weights, output int sum[Outputs]);
    int value[Cells];
    pixels(code, mask, value);
    for (int f = 0; f < Filters; f++) begin
      for (int u = 0; u < 2; u++) begin
        for (int v = 0; v < 2; v++) begin
          int total;
          total = weights.conv_bias[f];
          for (int k = 0; k < Channels; k++) begin
            for (int i = 0; i < Kernel; i++) begin
              for (int j = 0; j < Kernel; j++) begin
                total += weights.conv_weight[f][k][i][j] * pixel(value, k, 2 * u + i, 2 * v + j);
              end
            end
          end
          sum[4*f+2*u+v] = total;
        end
      end
    end
  endfunction

  static function void activation(int sum[Outputs], int unsigned shift1,
                                  output int activated[Outputs]);
    bit below = 1'b0;
    bit above = 1'b0;
    foreach (sum[o]) begin
      int value;
      value = (sum[o] < 0) ? 0 : sum[o] >>> shift1;
      activated[o] = (value > 255) ? 255 : value;
      below |= sum[o] < 0;
      above |= value > 255;
    end

    // Clamp hits, once a packet
    if (below) gdk_tb_cover::hit("ae_activation_clamp_zero");
    if (above) gdk_tb_cover::hit("ae_activation_clamp_top");
  endfunction

  // DENSE LAYER
  static function void dense(int activated[Outputs], gdk_tb_ae_weights_t weights,
                             output int sum[Latents]);
    for (int n = 0; n < Latents; n++) begin
      sum[n] = weights.dense_bias[n];
      for (int o = 0; o < Outputs; o++) sum[n] += weights.dense_weight[n][o] * activated[o];
    end
  endfunction

  // The arithmetic shift floors, so a negative sum stays negative.
  static function void latents(int sum[Latents], int unsigned shift2, int unsigned width,
                               output bit [7:0] latent[Latents]);
    int top = (1 << width) - 1;
    bit below = 1'b0;
    bit above = 1'b0;
    foreach (sum[n]) begin
      int value;
      value = sum[n] >>> shift2;
      latent[n] = 8'((value < 0) ? 0 : (value > top) ? top : value);
      below |= value < 0;
      above |= value > top;
    end

    // Clamp hits, once a packet
    if (below) gdk_tb_cover::hit("ae_latent_clamp_zero");
    if (above) begin
      gdk_tb_cover::hit("ae_latent_clamp_top");
      if (width == 1) gdk_tb_cover::hit("ae_latent_clamp_top_w1");
      if (width == 8) gdk_tb_cover::hit("ae_latent_clamp_top_w8");
    end
  endfunction

  static function void network(
      bit [6:0] code[Cells], bit [Cells-1:0] mask, gdk_tb_ae_weights_t weights, int unsigned shift1,
      int unsigned shift2, int unsigned width, output bit [7:0] latent[Latents]);
    int conv_sum [Outputs];
    int activated[Outputs];
    int dense_sum[Latents];
    convolution(code, mask, weights, conv_sum);
    activation(conv_sum, shift1, activated);
    dense(activated, weights, dense_sum);
    latents(dense_sum, shift2, width, latent);
  endfunction

  // PACKET FIELDS
  static function int unsigned count(int unsigned width);
    return (Latents * width + FieldBits - 1) / FieldBits;
  endfunction

  // Latent n takes W bits from stream bit W * n, most significant first, and the rest is zero.
  static function void fields(bit [7:0] latent[Latents], int unsigned width,
                              output bit [12:0] field[$]);
    bit stream[$];
    field.delete();
    foreach (latent[n]) begin
      for (int b = int'(width) - 1; b >= 0; b--) stream.push_back(latent[n][b]);
    end
    while (stream.size() % FieldBits != 0) stream.push_back(1'b0);
    for (int f = 0; f < stream.size() / FieldBits; f++) begin
      bit [12:0] value;
      for (int b = 0; b < FieldBits; b++) value[FieldBits-1-b] = stream[FieldBits*f+b];
      field.push_back(value);
    end
  endfunction

  // WEIGHT REGISTERS
  // A weight register holds bits 5:0, and a bias commits all 16 bits with its high byte.
  static function bit weight_register(bit [15:0] address);
    return address inside {[gdk_pkg::RegAeConvWeight : gdk_pkg::RegAeConvWeight + 16'd215],
                           [gdk_pkg::RegAeDenseWeight : gdk_pkg::RegAeDenseWeight + 16'd511]};
  endfunction

  static function bit bias_commit(bit [15:0] address);
    return address[0] && address inside {
        [gdk_pkg::RegAeConvBias : gdk_pkg::RegAeConvBias + 16'd15],
        [gdk_pkg::RegAeDenseBias : gdk_pkg::RegAeDenseBias + 16'd31]};
  endfunction

  static function void commit(inout gdk_tb_ae_weights_t weights, input bit [15:0] address,
                              input bit [15:0] value);
    int signed_weight = int'($signed(value[5:0]));
    int signed_bias = int'($signed(value));
    if (address >= gdk_pkg::RegAeDenseBias) begin
      weights.dense_bias[(address-gdk_pkg::RegAeDenseBias)/2] = signed_bias;
    end else if (address >= gdk_pkg::RegAeDenseWeight) begin
      int unsigned w = address - gdk_pkg::RegAeDenseWeight;
      weights.dense_weight[w/Outputs][w%Outputs] = signed_weight;
    end else if (address >= gdk_pkg::RegAeConvBias) begin
      weights.conv_bias[(address-gdk_pkg::RegAeConvBias)/2] = signed_bias;
    end else begin
      int unsigned w = address - gdk_pkg::RegAeConvWeight;
      weights.conv_weight[w/27][(w%27)/9][(w%9)/3][w%3] = signed_weight;
    end
  endfunction

  // Convolution weight w of the register map
  static function int conv_weight(gdk_tb_ae_weights_t weights, int unsigned w);
    return weights.conv_weight[w/27][(w%27)/9][(w%9)/3][w%3];
  endfunction

  static function int dense_weight(gdk_tb_ae_weights_t weights, int unsigned w);
    return weights.dense_weight[w/Outputs][w%Outputs];
  endfunction

  // The convolution of one set with the dense layer of another
  static function gdk_tb_ae_weights_t layers(gdk_tb_ae_weights_t convolution_set,
                                            gdk_tb_ae_weights_t dense_set);
    gdk_tb_ae_weights_t result = convolution_set;
    result.dense_weight = dense_set.dense_weight;
    result.dense_bias = dense_set.dense_bias;
    return result;
  endfunction

endclass
