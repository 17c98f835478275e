// CORDIC reference

package tb_gl_cordic_ref_pkg;

  localparam int STEPS = 16;
  localparam int ANGLE_COUNTS = 4096;
  localparam real PI = 3.14159265358979323846;

  // List the constants as the specification does
  localparam longint LISTED_ATAN[STEPS] = '{
      8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0
  };
  localparam longint LISTED_GAIN = 39797;

  typedef struct {
    longint mag;
    int phi;
  } cordic_result_t;

  // Compute an angle step and the gain from their definitions
  function automatic longint atan_step(input int i);
    return longint'($floor(65536.0 * $atan(2.0 ** (-i)) / (2.0 * PI) + 0.5));
  endfunction

  function automatic longint gain_value();
    real product;
    product = 1.0;
    for (int i = 0; i < STEPS; i++) begin
      product = product / $sqrt(1.0 + 2.0 ** (-2 * i));
    end
    return longint'($floor(65536.0 * product + 0.5));
  endfunction

  // Follow the specification's steps in 64-bit integers
  function automatic cordic_result_t cordic(input int width, input longint x, input longint y,
                                            input bit saturated);
    cordic_result_t result;
    longint x_value;
    longint y_value;
    longint z_value;
    longint x_next;
    longint turn;
    longint limit;
    limit = (longint'(1) << width) - 1;
    x_value = (x < 0 ? -x : x) * 256;
    y_value = (y < 0 ? -y : y) * 256;
    z_value = 0;
    for (int i = 0; i < STEPS; i++) begin
      if (y_value >= 0) begin
        x_next  = x_value + (y_value >>> i);
        y_value = y_value - (x_value >>> i);
        z_value = z_value + atan_step(i);
      end else begin
        x_next  = x_value - (y_value >>> i);
        y_value = y_value + (x_value >>> i);
        z_value = z_value - atan_step(i);
      end
      x_value = x_next;
    end
    result.mag = (x_value * gain_value() + (longint'(1) << 23)) >> 24;
    if (result.mag > limit || saturated) begin
      result.mag = limit;
    end
    if (x >= 0 && y >= 0) begin
      turn = z_value;
    end else if (x < 0 && y >= 0) begin
      turn = 32768 - z_value;
    end else if (x < 0) begin
      turn = 32768 + z_value;
    end else begin
      turn = 65536 - z_value;
    end
    turn = ((turn % 65536) + 65536) % 65536;
    result.phi = int'(((turn + 8) >> 4) % ANGLE_COUNTS);
    return result;
  endfunction

  // Check the bounds against the float vector
  function automatic bit magnitude_within(input longint x, input longint y, input longint mag);
    real length;
    real error;
    length = $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
    error  = real'(mag) - length;
    return error <= 1.0 + length / 65536.0 && -error <= 1.0 + length / 65536.0;
  endfunction

  function automatic bit phi_within(input longint x, input longint y, input int phi);
    real length;
    real exact;
    real error;
    length = $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
    if (length < 32.0) begin
      return 1'b1;
    end
    exact = $atan2(real'(y), real'(x)) * ANGLE_COUNTS / (2.0 * PI);
    error = real'(phi) - exact;
    error = error - ANGLE_COUNTS * $floor(error / ANGLE_COUNTS + 0.5);
    return error <= 1.0 && error >= -1.0;
  endfunction

endpackage
