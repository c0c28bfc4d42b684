// Crossing alignment. Once the lanes are ready we take the first good frame
// on any member lane, aim at the crossing five later and time every member's
// CRC word of that crossing. The latest one sets the schedule, which we ask
// for with a one-cycle request, and each lane keeps its offset to it. A member
// disabled before its frame B drops out for good, and once no member is left
// we wait for every enabled lane to lock, as after a link-reset.
module sae_link_align
  import sae_pkg::*;
#(
    parameter  sae_cfg_t    CFG     = SAE_CFG_DEFAULT,
    localparam int unsigned N_LANES = CFG.n_channels / LANE_CHANNELS
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input logic               link_reset,
    input logic               resync,
    input logic [N_LANES-1:0] lane_en,
    input logic [N_LANES-1:0] lane_locked,

    input logic [N_LANES-1:0] frame_done,
    input logic [N_LANES-1:0] frame_intact,
    input logic [N_LANES-1:0] frame_locked,
    input bx_t  [N_LANES-1:0] frame_bx,

    output logic                    align_req,
    output bx_t                     align_bx,
    output logic [PHASE_W-1:0]      align_phase,
    output logic                    aligned,
    output logic [N_LANES-1:0][7:0] lane_offset,
    output logic [N_LANES-1:0]      lane_in_window,

    output logic upset
);

  localparam int unsigned TIME_W = 7;
  localparam int unsigned TIMEOUT = 50;

  // Frame B reaches the first lane at most 90 cycles after the frame that set
  // it. If no lane delivers it by then we start again from a new first frame.
  localparam int unsigned MISS_LIMIT = 100;
  localparam int unsigned TARGET_AHEAD = 5;
  localparam int unsigned WINDOW_CYCLES = WINDOW * PERIOD;
  localparam int unsigned OFFSET_W = 8;

  // The request leaves one cycle after the latest CRC word reached stage B,
  // which is three cycles after it was at the lane input.
  localparam logic [PHASE_W-1:0] PHASE_AFTER_LATEST = PHASE_W'(2);

  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(PERIOD - 1);
  localparam bx_t BX_LAST = bx_t'(CFG.orbit_len - 1);

  typedef logic [N_LANES-1:0] lanes_t;
  typedef logic [TIME_W-1:0] time_t;

  typedef enum logic [1:0] {
    ST_WAIT_LOCK,
    ST_SEEK,
    ST_MEASURE,
    ST_IDLE
  } state_e;

  typedef struct packed {
    state_e             state;
    lanes_t             members;
    lanes_t             arrived;
    bx_t                target;
    time_t              timer;
    time_t              latest;
    logic [PHASE_W-1:0] phase;
    bx_t                bx;
  } measure_t;

  typedef struct packed {
    logic               aligned;
    logic               req;
    bx_t                bx;
    logic [PHASE_W-1:0] phase;
  } request_t;

  typedef struct packed {
    logic [N_LANES-1:0][OFFSET_W-1:0] offset;
    lanes_t                           in_window;
  } result_t;

  localparam measure_t MEASURE_RESET = '{state: ST_WAIT_LOCK, default: '0};

  measure_t               measure;
  measure_t               measure_next;
  time_t    [N_LANES-1:0] arrival;
  time_t    [N_LANES-1:0] arrival_next;
  request_t               request;
  request_t               request_next;
  result_t                result;
  result_t                result_next;

  lanes_t                 seen;
  lanes_t                 members_now;
  lanes_t                 enabled_seen;
  lanes_t                 member_seen;
  lanes_t                 candidates;
  lanes_t                 hits;
  lanes_t                 arrived_now;
  logic                   all_locked;
  logic                   none_left;
  logic                   waiting;
  logic                   seeking;
  logic                   started;
  logic                   finish;
  time_t                  now;
  time_t                  latest_now;
  bx_t                    target_enabled;
  bx_t                    target_member;
  bx_t                    target_next;
  time_t                  lane_time;
  time_t                  lane_offset_raw;

  logic     [        3:0] tmr_upset;

  function automatic bx_t bx_inc(bx_t value);
    return value >= BX_LAST ? '0 : value + 1'b1;
  endfunction

  // Crossing B of a first good frame, lowest lane first when several arrive
  // together
  function automatic bx_t target_of(lanes_t lanes, bx_t [N_LANES-1:0] bx);
    bx_t first;
    bx_t sum;
    first = '0;
    for (int lane = N_LANES - 1; lane >= 0; lane--) begin
      if (lanes[lane]) first = bx[lane];
    end
    sum = first + bx_t'(TARGET_AHEAD);
    return sum > BX_LAST ? sum - bx_t'(CFG.orbit_len) : sum;
  endfunction

  // Lane events
  assign seen = frame_done & frame_intact & frame_locked;
  assign all_locked = |lane_en && (lane_en & ~lane_locked) == '0;

  // Members still in. One that has delivered frame B stays when disabled.
  assign members_now = measure.members & (lane_en | measure.arrived);
  assign none_left = members_now == '0;
  assign waiting      = measure.state == ST_WAIT_LOCK ||
                        ((measure.state == ST_SEEK || measure.state == ST_MEASURE) && none_left);

  // First good frame. Both choices are formed and one is taken at the end, so
  // the wait decision stays off the select and adder path.
  assign enabled_seen = seen & lane_en;
  assign member_seen = enabled_seen & measure.members;
  assign candidates = waiting ? enabled_seen : member_seen;
  assign target_enabled = target_of(enabled_seen, frame_bx);
  assign target_member = target_of(member_seen, frame_bx);
  assign target_next = waiting ? target_enabled : target_member;

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      hits[lane] = seen[lane] && frame_bx[lane] == measure.target;
    end
    hits = hits & members_now & ~measure.arrived;
  end

  assign started = measure.arrived != '0;
  assign now = started ? measure.timer : '0;
  assign latest_now = hits != '0 ? now : measure.latest;
  assign arrived_now = measure.arrived | hits;
  assign finish      = measure.state == ST_MEASURE &&
                       !none_left &&
                       (arrived_now == members_now || (started && measure.timer == time_t'(TIMEOUT)));

  // Measurement
  always_comb begin
    measure_next = measure;
    arrival_next = arrival;
    seeking      = 1'b0;

    // Requested schedule, counted from the latest arrival
    if (measure.phase == PHASE_LAST) begin
      measure_next.phase = '0;
      measure_next.bx    = bx_inc(measure.bx);
    end else begin
      measure_next.phase = measure.phase + 1'b1;
    end

    // Waiting for the lanes, also once no member is left
    if (waiting) begin
      measure_next.state = ST_WAIT_LOCK;
      if (all_locked) begin
        measure_next.members = lane_en;
        seeking = 1'b1;
      end
    end else begin
      case (measure.state)
        ST_SEEK: begin
          measure_next.members = members_now;
          seeking = 1'b1;
        end

        ST_MEASURE: begin
          measure_next.members = members_now;

          if (started && !finish) measure_next.timer = measure.timer + 1'b1;
          else if (!started && hits != '0) measure_next.timer = time_t'(1);
          else if (!started) measure_next.timer = measure.timer + 1'b1;

          if (!started && hits == '0 && measure.timer == time_t'(MISS_LIMIT)) begin
            measure_next.state = ST_SEEK;
            measure_next.timer = '0;
          end

          if (hits != '0) begin
            measure_next.latest = now;
            measure_next.phase  = PHASE_AFTER_LATEST;
            measure_next.bx     = bx_inc(measure.target);
          end
          measure_next.arrived = arrived_now;

          for (int lane = 0; lane < N_LANES; lane++) begin
            if (hits[lane]) arrival_next[lane] = now;
          end

          if (finish) measure_next.state = ST_IDLE;
        end

        default: ;
      endcase
    end

    if (seeking && candidates != '0) begin
      measure_next.state   = ST_MEASURE;
      measure_next.target  = target_next;
      measure_next.arrived = '0;
      measure_next.timer   = '0;
      measure_next.latest  = '0;
    end else if (seeking) begin
      measure_next.state = ST_SEEK;
    end

    // A resync measures the lanes locked now, a link-reset waits for all
    if (link_reset) begin
      measure_next.state   = ST_WAIT_LOCK;
      measure_next.arrived = '0;
    end else if (resync) begin
      measure_next.members = lane_en & lane_locked;
      measure_next.arrived = '0;
      measure_next.state   = (lane_en & lane_locked) == '0 ? ST_WAIT_LOCK : ST_SEEK;
    end
  end

  sae_tmr_reg #(
      .T    (measure_t),
      .RESET(MEASURE_RESET),
      .GATED(1'b0)
  ) u_measure (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (measure_next),
      .q        (measure),
      .upset    (tmr_upset[0])
  );

  sae_tmr_reg #(
      .T    (time_t[N_LANES-1:0]),
      .RESET('0)
  ) u_arrival (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (measure.state == ST_MEASURE),
      .d        (arrival_next),
      .q        (arrival),
      .upset    (tmr_upset[1])
  );

  // Request and status
  always_comb begin
    request_next     = request;
    request_next.req = finish;
    if (finish) begin
      request_next.aligned = 1'b1;
      request_next.bx      = measure_next.bx;
      request_next.phase   = measure_next.phase;
    end
    if (link_reset || resync) request_next.aligned = 1'b0;
  end

  sae_tmr_reg #(
      .T    (request_t),
      .RESET('0),
      .GATED(1'b0)
  ) u_request (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (request_next),
      .q        (request),
      .upset    (tmr_upset[2])
  );

  // Offsets, kept until the next alignment ends. A lane left out reads 255.
  always_comb begin
    result_next = result;
    for (int lane = 0; lane < N_LANES; lane++) begin
      lane_time       = hits[lane] ? now : arrival[lane];
      lane_offset_raw = latest_now - lane_time;
      if (arrived_now[lane]) begin
        result_next.offset[lane]    = OFFSET_W'(lane_offset_raw);
        result_next.in_window[lane] = lane_offset_raw <= time_t'(WINDOW_CYCLES);
      end else begin
        result_next.offset[lane]    = '1;
        result_next.in_window[lane] = 1'b0;
      end
    end
  end

  sae_tmr_reg #(
      .T    (result_t),
      .RESET('0)
  ) u_result (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (finish),
      .d        (result_next),
      .q        (result),
      .upset    (tmr_upset[3])
  );

  assign align_req      = request.req;
  assign align_bx       = request.bx;
  assign align_phase    = request.phase;
  assign aligned        = request.aligned;
  assign lane_offset    = result.offset;
  assign lane_in_window = result.in_window;
  assign upset          = |tmr_upset;

`ifndef SYNTHESIS
  a_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) align_req |=> !align_req);
  a_req_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    align_req |-> align_phase <= PHASE_LAST && align_bx <= BX_LAST);
  // A resync or link-reset in the finishing cycle clears aligned, and the
  // request still leaves
  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish && !link_reset && !resync |=> align_req && aligned);
  a_command_clears :
  assert property (@(posedge clk) disable iff (!rst_n) link_reset || resync |=> !aligned);
  a_members_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    measure.state inside {ST_SEEK, ST_MEASURE} |->
      measure.members != '0 && (measure.arrived & ~measure.members) == '0);
  a_members_shrink :
  assert property (@(posedge clk) disable iff (!rst_n)
    measure.state inside {ST_SEEK, ST_MEASURE} && !waiting && !resync |->
      (measure_next.members & ~measure.members) == '0);
  a_timer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    measure.timer <= time_t'(MISS_LIMIT) && (measure.arrived == '0 || measure.timer <= time_t'(TIMEOUT)));
`endif

endmodule
