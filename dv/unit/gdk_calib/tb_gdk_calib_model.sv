// Full-width reference arithmetic for calibration and selection testbenches.
package tb_gdk_calib_model;

  localparam longint unsigned CalMax = (longint'(1) << 22) - 1;

  function automatic longint unsigned linear(input int unsigned code);
    int unsigned exponent;
    int unsigned mantissa;
    exponent = code / 8;
    mantissa = code % 8;
    if (exponent == 0) begin
      return 16 * longint'(mantissa);
    end
    return 16 * longint'(8 + mantissa) * (longint'(1) << (exponent - 1));
  endfunction

  function automatic longint unsigned calibrated(input int unsigned code, input int unsigned gain);
    longint unsigned full;
    full = (linear(code) * longint'(gain)) / 2048;
    return (full > CalMax) ? CalMax : full;
  endfunction

  function automatic int unsigned recompress(input longint unsigned value);
    longint unsigned scaled;
    int unsigned top;
    scaled = value / 16;
    if (scaled < 8) begin
      return int'(scaled);
    end
    top = 0;
    while ((scaled >> (top + 1)) != 0) begin
      top++;
    end
    return (top - 2) * 8 + int'((scaled >> (top - 3)) % 8);
  endfunction

endpackage
