// Behavioural model of calibration, the lane frame of each crossing and quantization
package front_model_pkg;

  // One frame of a lane filed under a crossing's slot
  typedef struct {
    bit committed;  // good pattern and CRC, no lost word
    int bx;
    int commit;     // cycle of the commit beat
    bit dropped;    // cleared by a resync before the read
  } lane_frame_t;

  class front_model;

    // A lane gives a crossing at most one frame, the first one in arrival order
    // that meets every condition of use. Frames after it change nothing, and a
    // frame that is not used keeps no later one out. Returns its index, or -1.
    static function int used_frame(lane_frame_t frames[$], int bx, int deadline);
      foreach (frames[i]) begin
        if (frames[i].committed && frames[i].bx == bx && frames[i].commit <= deadline &&
            !frames[i].dropped)
          return i;
      end
      return -1;
    endfunction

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
