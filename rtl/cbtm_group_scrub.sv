// Group scrubber: keeps stored group times within reach of now and marks full buckets.
module cbtm_group_scrub
  import cbtm_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    init_done,
    input  time_t   now,
    output logic    read_wanted,
    input  logic    read_granted,
    output group_t  group,
    input  spoint_t read_s_point,
    input  time_t   read_eligible,
    input  logic    read_full,
    input  time_t   read_tau,
    input  logic    other_write,  // a write of any group by another writer
    input  group_t  other_group,
    output logic    write_wanted,
    input  logic    write,
    output spoint_t write_s_point,
    output time_t   write_eligible,
    output logic    write_full,
    output logic    cancel
);

  localparam group_t LAST_GROUP = group_t'(NUM_GROUPS - 1);

  typedef enum logic [1:0] {
    SCRUB_WAIT,
    SCRUB_READ,
    SCRUB_CHECK,
    SCRUB_WRITE
  } scrub_state_e;

  scrub_state_e state_q;
  logic [$clog2(SCRUB_PERIOD)-1:0] timer;
  group_t next_group;
  logic needed;
  time_t s_offset;
  time_t e_offset;
  time_t tdt_offset;  // ceil(S_g) + tau_g - now
  logic becomes_full;

  assign read_wanted = (state_q == SCRUB_READ);
  assign group = next_group;
  assign s_offset = read_s_point[SPOINT_W-1:FRAC_W] - now;
  assign e_offset = read_eligible - now;
  assign tdt_offset = read_s_point[SPOINT_W-1:FRAC_W]
      + TIME_W'(read_s_point[FRAC_W-1:0] != '0) + read_tau - now;
  assign becomes_full = !read_full && (tdt_offset >= AHEAD_WINDOW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= SCRUB_WAIT;
      timer      <= '0;
      next_group <= '0;
      cancel     <= 1'b0;
      needed     <= 1'b0;
    end else if (init_done) begin
      timer <= timer + 1'b1;
      // A write before the read is in the word read, so only a write from
      // the read cycle on cancels the visit.
      if (state_q != SCRUB_WAIT && (state_q != SCRUB_READ || read_granted)
          && other_write && other_group == next_group) begin
        cancel <= 1'b1;
      end
      case (state_q)
        SCRUB_WAIT: begin
          if (timer == '1) begin
            state_q <= SCRUB_READ;
            cancel  <= 1'b0;
          end
        end
        SCRUB_READ: begin
          if (read_granted) begin
            state_q <= SCRUB_CHECK;
          end
        end
        SCRUB_CHECK: begin
          state_q <= SCRUB_WRITE;
          needed <= (s_offset >= AHEAD_WINDOW && s_offset < FLOOR_LEAD)
              || (e_offset >= AHEAD_WINDOW && e_offset < FLOOR_LEAD) || becomes_full;
        end
        SCRUB_WRITE: begin
          if (write || cancel || !needed) begin
            state_q    <= SCRUB_WAIT;
            next_group <= (next_group == LAST_GROUP) ? '0 : next_group + 1'b1;
          end
        end
        default: state_q <= SCRUB_WAIT;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SCRUB_CHECK) begin
      write_s_point  <= read_s_point;
      write_eligible <= read_eligible;
      write_full     <= read_full;
      if (s_offset >= AHEAD_WINDOW && s_offset < FLOOR_LEAD) begin
        write_s_point <= {now + FLOOR_LEAD, FRAC_W'(0)};
      end
      if (e_offset >= AHEAD_WINDOW && e_offset < FLOOR_LEAD) begin
        write_eligible <= now + FLOOR_LEAD;
      end
      if (becomes_full) begin
        write_full <= 1'b1;
      end
    end
  end

  assign write_wanted = (state_q == SCRUB_WRITE) && needed;

endmodule
