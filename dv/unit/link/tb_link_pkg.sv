// Reference model of one input lane, written from the interface specification
package tb_link_pkg;

  localparam int ORBIT_LEN = 3564;
  localparam int MAX_LEAD = 4;
  localparam int BEAT_LAG = 3;  // lane input to lane_beat, in cycles

  typedef struct {
    bit energy_valid;
    int word;
    int energy;
    int slot;
    bit commit;
    int bx;
  } beat_t;

  // Frame end as seen by the alignment model
  typedef struct {
    bit done;
    bit intact;
    bit locked;
    int bx;
  } frame_event_t;

  function automatic int bx_next(int bx);
    return bx >= ORBIT_LEN - 1 ? 0 : bx + 1;
  endfunction

  function automatic bit [15:0] crc_step(bit [15:0] crc, bit [15:0] data);
    bit [15:0] c;
    c = crc;
    for (int i = 15; i >= 0; i--) begin
      if (c[15] ^ data[i]) c = {c[14:0], 1'b0} ^ 16'h1021;
      else c = {c[14:0], 1'b0};
    end
    return c;
  endfunction

  localparam longint COUNT_MAX = 64'hFFFF_FFFF;

  function automatic longint count_up(longint count);
    return count < COUNT_MAX ? count + 1 : COUNT_MAX;
  endfunction

  class lane_ref;
    // Word lock
    int            pos;
    bit            skip;
    bit            locked;
    bit            fresh;
    int            run;
    int            prev_bx;
    bit            reset_due;

    // Frame in flight
    bit     [15:0] words        [10];
    bit            lost;
    int            cross_bx;
    int            cross_seq;
    bit            frame_locked;
    bit            accept;
    int            slot;

    // Counters
    longint        crc_err;
    longint        lock_loss;
    longint        align_err;

    function new();
      reset();
    endfunction

    function void reset();
      pos          = 0;
      skip         = 0;
      locked       = 0;
      fresh        = 1;
      run          = 0;
      prev_bx      = 0;
      reset_due    = 0;
      lost         = 0;
      frame_locked = 0;
      accept       = 0;
      slot         = 0;
      crc_err      = 0;
      lock_loss    = 0;
      align_err    = 0;
    endfunction

    // A link-reset in cycle R takes the lane to hunt after the word of R-1, so a
    // frame whose CRC word came just before R is still judged in its own lock
    // state and counted. That word sends no energy, and the lane reads as
    // unlocked from R+1.
    function void link_reset();
      reset_due = 1;
    endfunction

    function bit shows_locked();
      return locked && !reset_due;
    endfunction

    function void hunt_after_reset();
      if (!reset_due) return;
      locked       = 0;
      fresh        = 1;
      run          = 0;
      frame_locked = 0;
      reset_due    = 0;
    endfunction

    // One input word. Returns the beat expected BEAT_LAG cycles later and
    // reports a frame end.
    function void step(bit [15:0] data, bit valid, int sched_bx, int sched_seq, int good_needed,
                       int bad_needed, output beat_t beat, output frame_event_t event_out,
                       output bit crc_event, output bit align_event, output bit loss_event);
      bit        pattern_ok;
      bit        crc_ok;
      bit        intact;
      bit        seq_ok;
      bit        good;
      bit [15:0] crc;
      int        bx;
      int        lead;

      beat        = '{default: 0};
      event_out   = '{default: 0};
      crc_event   = 0;
      align_event = 0;
      loss_event  = 0;

      if (skip) begin
        skip = 0;
        hunt_after_reset();
        return;
      end

      words[pos] = data;
      if (pos == 0) begin
        lost         = !valid;
        cross_bx     = sched_bx;
        cross_seq    = sched_seq;
        frame_locked = locked;
        bx           = int'(data[11:0]);
        lead         = bx - cross_bx;
        if (lead < 0) lead += ORBIT_LEN;
        accept = lead <= MAX_LEAD;
        slot   = (cross_seq + lead) % 8;
      end else begin
        lost = lost || !valid;
      end

      bx = int'(words[0][11:0]);

      if (pos >= 1 && pos <= 8 && frame_locked && accept && !reset_due) begin
        beat.energy_valid = 1;
        beat.word         = pos - 1;
        beat.energy       = int'(data);
        beat.slot         = slot;
        beat.bx           = bx;
      end

      if (pos == 9) begin
        crc = 16'hFFFF;
        for (int w = 0; w < 9; w++) crc = crc_step(crc, words[w]);
        pattern_ok = words[0][15:12] == 4'hA;
        crc_ok     = crc == data;
        intact     = pattern_ok && crc_ok && !lost;

        if (frame_locked && accept && intact) begin
          beat.commit = 1;
          beat.slot   = slot;
          beat.bx     = bx;
        end
        if (frame_locked && (!crc_ok || lost)) begin
          crc_err = count_up(crc_err);
          crc_event = 1;
        end
        if (frame_locked && intact && !accept) begin
          align_err = count_up(align_err);
          align_event = 1;
        end

        event_out = '{done: 1, intact: intact, locked: frame_locked, bx: bx};

        seq_ok  = bx == bx_next(prev_bx);
        good    = intact && (seq_ok || (!locked && fresh));
        prev_bx = intact ? bx : bx_next(prev_bx);
        if (!locked) begin
          if (good) begin
            fresh = 0;
            run++;
            if (run >= good_needed) begin
              locked = 1;
              run    = 0;
            end
          end else begin
            run   = 0;
            fresh = 1;
            skip  = 1;
          end
        end else if (good) begin
          run = 0;
        end else begin
          run++;
          if (run >= bad_needed) begin
            locked     = 0;
            fresh      = 1;
            run        = 0;
            lock_loss  = count_up(lock_loss);
            loss_event = 1;
          end
        end
      end

      pos = pos == 9 ? 0 : pos + 1;
      hunt_after_reset();
    endfunction
  endclass

endpackage
