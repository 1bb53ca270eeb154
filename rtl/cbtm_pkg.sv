// Shared parameters, field widths and payload types of Camelback-TM.
package cbtm_pkg;

  // BUILD PARAMETERS
`ifdef CBTM_FORMAL
  localparam int NUM_QUEUES = 2;
  localparam int NUM_GROUPS = 2;
`ifdef CBTM_FORMAL_GROUP
  localparam int NUM_CLASSES = 2;  // group limiter harness
`else
  localparam int NUM_CLASSES = 4;
`endif
  localparam int NUM_DESCRIPTORS = 4;
`elsif CBTM_REDUCED
  localparam int NUM_QUEUES = 256;
  localparam int NUM_GROUPS = 64;
  localparam int NUM_CLASSES = 4;
  localparam int NUM_DESCRIPTORS = 4096;
`else
  localparam int NUM_QUEUES = 8192;
  localparam int NUM_GROUPS = 512;
  localparam int NUM_CLASSES = 8;
  localparam int NUM_DESCRIPTORS = 65536;
`endif

  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int GROUP_W = $clog2(NUM_GROUPS);
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam int DESC_W = $clog2(NUM_DESCRIPTORS);
  localparam int COUNT_W = DESC_W + 1;  // 0 .. NUM_DESCRIPTORS inclusive

  // TIME AND ARITHMETIC
  localparam int TIME_W = 48;  // ticks of 1/64 byte-time, modulo 2^48
  localparam int FRAC_W = 16;
  localparam int SPOINT_W = TIME_W + FRAC_W;  // bucket point S with fraction
  localparam int INTERVAL_W = 40;  // ticks per byte, 24.16
  localparam int BURST_W = 25;  // bytes, 0 .. 2^24
  localparam int TAU_W = 50;  // burst tolerance in whole ticks
  localparam int LEN_W = 14;  // frame and wire lengths in bytes
  localparam int PROD_W = LEN_W + INTERVAL_W;  // w * I, 38.16
  localparam int LIMIT_W = 43;  // debt limit 591,104 * I_s, whole ticks, below 2^43 at 1 Mb/s
  localparam int GEN_W = 8;
  localparam int HANDLE_W = 32;
  localparam int OVERHEAD_W = 8;
  localparam int LEAD_W = 32;

  localparam int TICKS_PER_CYCLE = 5000;

  // Arrival time seen by the recurrences, ahead of the enqueue handshake by
  // the unobstructed latency from that handshake to the presentation of the
  // command, so that the pipeline does not count against timeliness.
  localparam int ARRIVAL_OFFSET_CYCLES = 19;
  localparam int ARRIVAL_OFFSET = ARRIVAL_OFFSET_CYCLES * TICKS_PER_CYCLE;
  localparam int TICKS_PER_BYTE = 64;
  localparam int LEN_MIN = 64;
  localparam int LEN_MAX = 9216;
  localparam int WIRE_EXTRA = 20;  // preamble and inter-frame gap
  localparam int LATE_WIRE_BYTES = LEN_MAX + WIRE_EXTRA;  // plus overhead

  localparam logic [TIME_W-1:0] DUE_HORIZON = TIME_W'(1) << 45;
  localparam int AHEAD_WINDOW_W = 43;
  localparam logic [TIME_W-1:0] AHEAD_WINDOW = TIME_W'(1) << AHEAD_WINDOW_W;
  localparam logic [TIME_W-1:0] FLOOR_LEAD = TIME_W'(1) << 45;  // scrubber floor is now + 2^45
  localparam logic [TIME_W-1:0] CLAMP_BEHIND = (TIME_W'(1) << 45) * TIME_W'(7);  // 2^48 - 2^45
  localparam int SCRUB_PERIOD = 1024;

  localparam logic [INTERVAL_W-1:0] INTERVAL_MIN = INTERVAL_W'(64) << FRAC_W;
  localparam logic [INTERVAL_W-1:0] INTERVAL_MAX = INTERVAL_W'(12_800_000) << FRAC_W;
  localparam logic [BURST_W-1:0] BURST_MAX = BURST_W'(1) << 24;

  // TIMING WHEEL
  // Three levels must reach 2^44 ticks ahead, past the largest debt limit and
  // the release lead, so WHEEL_SLOT_SHIFT + 3 * WHEEL_SLOT_W must be 44 or more.
  localparam int WHEEL_LEVELS = 3;
`ifdef CBTM_FORMAL
  localparam int WHEEL_SLOT_W = 7;  // 128 slots per level, the fewest the scan takes
  localparam int WHEEL_SLOT_SHIFT = 8;
`elsif CBTM_REDUCED
  localparam int WHEEL_SLOT_W = 11;  // 2,048 slots per level, for the layout flow
  localparam int WHEEL_SLOT_SHIFT = 11;
`else
  localparam int WHEEL_SLOT_W = 12;  // 4,096 slots per level
  localparam int WHEEL_SLOT_SHIFT = 11;  // level-0 slot is 2^11 ticks
`endif
  localparam int WHEEL_LEVEL_SHIFT = WHEEL_SLOT_W;
`ifdef CBTM_FORMAL
  localparam int WHEEL_SPAN_W = WHEEL_SLOT_SHIFT + 3 * WHEEL_SLOT_W;  // harness keeps E within it
`else
  localparam int WHEEL_SPAN_W = LIMIT_W + 1;
`endif

  // GROUP PARKING
  localparam int CHARGE_W = 38;  // ceil(w * I_s) of a group in whole ticks, below 2^38

  // FLOW CONTROL
  localparam int FEEDBACK_DEPTH = 16;  // feedback FIFO in the queue state table

  // SAME-QUEUE RUNS
  localparam int RUN_SLOTS = 16;
  localparam int RUN_SLOT_W = $clog2(RUN_SLOTS);
  localparam int RING_DEPTH = 16;  // descriptors held by one run slot
  // Slots in use, up to RUN_SLOTS. The shipped builds keep them at zero
  // until the top-level tests pass with them (doc/known_issues.rst).
`ifdef CBTM_RUNS_ON
  localparam int RUN_SLOTS_BUILT = RUN_SLOTS;
`else
  localparam int RUN_SLOTS_BUILT = 0;
`endif
  localparam int MORE_W = 5;  // queue depth after a pop or release, saturated
  localparam int MORE_MAX = (1 << MORE_W) - 1;
  localparam int RUN_NUMBER_W = 2;  // stepped at each allocation of a slot

  // GLOBAL REGISTER RESET VALUES
  localparam logic [LEAD_W-1:0] RELEASE_LEAD_RESET = 160_000;  // 32 cycles
  localparam logic [LEAD_W-1:0] LOOKAHEAD_RESET = 240_000;  // 48 cycles

  // FIELD TYPES
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [SPOINT_W-1:0] spoint_t;
  typedef logic [INTERVAL_W-1:0] interval_t;
  typedef logic [TAU_W-1:0] tau_t;
  typedef logic [PROD_W-1:0] product_t;
  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [DESC_W-1:0] desc_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [CHARGE_W-1:0] charge_t;
  typedef logic [MORE_W-1:0] more_t;
  typedef logic [RUN_SLOT_W-1:0] run_slot_t;
  typedef logic [RUN_NUMBER_W-1:0] run_number_t;

  typedef enum logic [7:0] {
    REJ_NONE           = 8'd0,
    REJ_QUEUE_RANGE    = 8'd1,
    REJ_QUEUE_DISABLED = 8'd2,
    REJ_LENGTH         = 8'd3,
    REJ_QUEUE_LIMIT    = 8'd4,
    REJ_SHARED_LIMIT   = 8'd5
  } reject_reason_e;

  // STREAM FIELD LAYOUTS
  // Enqueue TDATA[63:0]
  localparam int ENQ_QUEUE_LSB = 0;  // 16 bits
  localparam int ENQ_LENGTH_LSB = 16;  // 16 bits
  localparam int ENQ_HANDLE_LSB = 32;  // 32 bits

  // Reject TDATA[63:0]
  localparam int REJ_QUEUE_LSB = 0;  // 16 bits
  localparam int REJ_REASON_LSB = 16;  // 8 bits
  localparam int REJ_HANDLE_LSB = 32;  // 32 bits

  // Dispatch TDATA[127:0]
  localparam int DISP_HANDLE_LSB = 0;  // 32 bits
  localparam int DISP_LENGTH_LSB = 32;  // 16 bits
  localparam int DISP_QUEUE_LSB = 48;  // 16 bits
  localparam int DISP_CLASS_LSB = 64;  // 4 bits
  localparam int DISP_STAMP_LSB = 80;  // 48 bits

  // Dispatch TUSER[127:0]
  localparam int DUSER_ELIGIBLE_LSB = 0;  // 48 bits
  localparam int DUSER_DUE_LSB = 48;  // 48 bits
  localparam int DUSER_GEN_LSB = 96;  // 8 bits
  localparam int DUSER_GROUP_GEN_LSB = 104;  // 8 bits
  localparam int DUSER_GROUP_LSB = 112;  // 16 bits

  // UNIT PAYLOADS
  typedef struct packed {
    queue_t queue;
    len_t   len;
    time_t  arrival;
  } act_t;

  typedef struct packed {
    queue_t  queue;
    handle_t handle;
    len_t    len;
    logic    last;  // the queue is empty after this pop
    len_t    next_len;  // length of the new head when last is clear
  } pop_rsp_t;

  typedef enum logic {
    POP_HEAD    = 1'b0,  // free the head and read its record and link
    POP_RELEASE = 1'b1   // free the head, whose link the client gives, and read nothing
  } pop_kind_e;

  // A descriptor read ahead by a run slot, nothing changes in its queue
  typedef struct packed {
    run_slot_t   slot;
    run_number_t run;
    handle_t     handle;
    len_t        len;
    desc_t       link;  // the descriptor behind it, valid only if one was there at the read
    len_t        next_len;
    logic        link_valid;
    desc_t       second_link;  // two places behind it
    logic        second_valid;
  } read_rsp_t;

  // A queue's entry, from formation to pick
  typedef struct packed {
    queue_t   queue;
    class_t   cls;
    group_t   group;
    gen_t     gen;
    len_t     wire_len;  // wire bytes of the head packet
    time_t    eligible;
    time_t    due;
    product_t prod_sustain;  // wire * I_s
    product_t prod_peak;  // wire * I_p
  } entry_t;

  // A popped descriptor, carried by an entry that dispatch returned to its heap
  typedef struct packed {
    logic     valid;
    pop_rsp_t rsp;
  } held_desc_t;

  // An entry in the scheduler and on the paths around it
  typedef struct packed {
    entry_t     entry;
    time_t      tie;  // FIFO order among equal due dates, set at group admission
    charge_t    charge;  // ceil(w * I_s) of the group, set at admission, zero for a disabled group
    held_desc_t desc;
  } sched_entry_t;

  // An entry that dispatch gives back to the group limiter
  typedef struct packed {
    sched_entry_t item;
    logic         bounce;  // to the head of its parked list, otherwise to its heap
    logic         pending;  // its lookup reported a waiting group commit
    time_t        group_eligible;  // exact E_g of the group at the bounce
  } return_t;



  // CONFORMANCE CALCULATOR
  localparam int CALC_LATENCY = 6;  // op to result, cycles
  typedef enum logic [2:0] {
    CALC_ACTIVATE = 3'd0,
    CALC_FEEDBACK = 3'd1,
    CALC_COMMIT   = 3'd2,
    CALC_SCRUB    = 3'd3,
    CALC_RESUME   = 3'd4   // exact times given, optional switch, optional entry
  } calc_kind_e;

  typedef struct packed {
    spoint_t s_point;  // S = TDT - tau
    time_t   e_stored;  // eligible time kept while idle
    time_t   d_slack;  // minimal due slack kept while idle
    logic    full;  // TDT at or before now, S and E_st unused
  } queue_times_t;

  typedef struct packed {
    queue_t       queue;
    gen_t         gen;
    time_t        departure;
    time_t        eligible;
    product_t     prod_sustain;
    product_t     prod_peak;
    logic         last;
    len_t         next_len;
    logic         run;  // the run slot holds the next packet, so no entry is formed
    logic         exact;  // times hold the exact state after the departure
    logic         run_end;  // no departure, the entry is formed from times and next_len
    queue_times_t times;
    logic         late;
  } feedback_t;

  // Contract and bucket state of a queue, copied into dispatch for run starts
  typedef struct packed {
    spoint_t   s_point;
    logic      full;
    tau_t      tau;
    interval_t sustain;
    interval_t peak;
  } run_seed_t;

  typedef struct packed {
    interval_t sustain;
    interval_t peak;
    tau_t tau;
    logic [LIMIT_W-1:0] debt_limit;
  } contract_t;

  typedef struct packed {
    calc_kind_e kind;
    queue_t queue;
    class_t cls;  // entry fields
    group_t group;
    gen_t gen;
    time_t now;
    time_t departure;  // FEEDBACK: a of the departed packet
    logic form_entry;
    time_t arrival;  // A of the packet whose entry is formed
    len_t wire_len;  // wire bytes of the packet whose entry is formed
    logic [OVERHEAD_W-1:0] overhead;
    time_t carried_eligible;  // FEEDBACK: the departed packet's values
    product_t carried_sustain;
    product_t carried_peak;
    queue_times_t times;
    contract_t contract;  // contract in force before this op
    logic switch_contract;  // COMMIT, or FEEDBACK or RESUME with a pending commit
    contract_t next_contract;
    logic entry_out;  // SCRUB: entry-out flag of the queue
  } calc_op_t;

  typedef struct packed {
    calc_kind_e kind;
    queue_t queue;
    queue_times_t times;  // write-back for FEEDBACK, COMMIT, SCRUB and RESUME
    logic entry_valid;
    entry_t entry;
    logic late;
  } calc_res_t;

  // CONFIGURATION
  typedef struct packed {
    interval_t sustain;
    interval_t peak;
    burst_t burst;
    logic [2:0] cls;
    logic [8:0] group;
    count_t limit;
    logic enable;
  } queue_cfg_t;

  typedef struct packed {
    interval_t sustain;
    interval_t peak;
    burst_t burst;
    logic enable;
  } group_cfg_t;

  // Derived at commit so that units need no multiplier for it
  typedef struct packed {
    tau_t tau;  // floor(burst * sustain) in whole ticks
    logic [LIMIT_W-1:0] debt_limit;  // ceil(64 * 9,236 * sustain) in whole ticks
  } contract_derived_t;

  typedef struct packed {
    queue_t queue;
    queue_cfg_t cfg;
    contract_derived_t derived;
  } queue_commit_t;

  typedef struct packed {
    group_t group;
    group_cfg_t cfg;
    contract_derived_t derived;
  } group_commit_t;

  typedef struct packed {
    queue_t queue;
    logic   enable;
    count_t limit;
  } desc_commit_t;

  typedef struct packed {
    logic [OVERHEAD_W-1:0] overhead;
    logic [LEAD_W-1:0]     release_lead;
    logic [LEAD_W-1:0]     lookahead;
    logic [7:0][2:0]       pause_map;  // priority to class
    count_t                shared_limit;
  } global_cfg_t;

  // Run side of a dispatch command
  typedef struct packed {
    logic      lane;  // a run queue's packet, whose E and state come from the slot
    logic      ring;  // picked from the slot, not the starting packet
    run_slot_t slot;
    handle_t   handle;
    len_t      len;
    logic      released;
    len_t      next_len;  // from the ring entry, for a release
  } run_command_t;

  // Signed modular difference a - b
  function automatic logic signed [TIME_W-1:0] time_diff(time_t a, time_t b);
    return $signed(a - b);
  endfunction

endpackage
