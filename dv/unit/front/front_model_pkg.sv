// Behavioural model of calibration and quantization
package front_model_pkg;

  class front_model;

    static function int unsigned calibrate(int unsigned raw, int unsigned pedestal,
                                           int unsigned gain);
      longint unsigned above;
      longint unsigned scaled;
      above  = (raw > pedestal) ? longint'(raw) - longint'(pedestal) : 0;
      scaled = (above * gain + 128) / 256;
      return (scaled > 65535) ? 65535 : int'(scaled);
    endfunction

    static function int unsigned bit_length(int unsigned value);
      int unsigned length = 0;
      while (value != 0) begin
        length++;
        value = value / 2;
      end
      return length;
    endfunction

    static function int unsigned exponent(int unsigned module_sum, int unsigned q_offset);
      int e;
      e = int'(bit_length(module_sum)) - 7 - int'(q_offset);
      if (e < 0) e = 0;
      if (e > 15) e = 15;
      return e;
    endfunction

    // Round half to even of energy / 2^e, then clip at 127
    static function int unsigned activation(int unsigned energy, int unsigned e,
                                            output bit clipped);
      int unsigned divisor;
      int unsigned quotient;
      int unsigned remainder;
      int unsigned result;
      divisor   = 1 << e;
      quotient  = energy / divisor;
      remainder = energy % divisor;
      result    = quotient;
      if (2 * remainder > divisor) result = quotient + 1;
      else if (2 * remainder == divisor && (quotient % 2) == 1) result = quotient + 1;
      clipped = result > 127;
      return clipped ? 127 : result;
    endfunction

  endclass

endpackage
