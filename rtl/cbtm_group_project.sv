// Projected group eligibility as an offset from now, with the charges of sends made after the read.
module cbtm_group_project
  import cbtm_pkg::*;
#(
    parameter int SUM_W = CHARGE_W + QUEUE_W,
    localparam int TOTAL_W = SUM_W + 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,

    // Stage 1: the charge and state reads of the cycle before, and the entry
    input  logic    [NUM_CLASSES-1:0][SUM_W-1:0]   added_admit,
    input  logic    [NUM_CLASSES-1:0][SUM_W-1:0]   added_return,
    input  logic    [NUM_CLASSES-1:0][SUM_W-1:0]   retired,
    input  group_t                                group,
    input  class_t                                cls,
    input  logic    [NUM_CLASSES-1:0]              paused,
    input  time_t                                 eligible,
    input  logic                                  full,
    input  time_t                                 now,
    input  logic    [LEAD_W-1:0]                   release_lead,

    // Charged sends decided in this cycle by admission and by returns
    input  logic                                  admit_send_valid,
    input  group_t                                admit_send_group,
    input  class_t                                admit_send_class,
    input  charge_t                               admit_send_charge,
    input  logic                                  return_send_valid,
    input  group_t                                return_send_group,
    input  class_t                                return_send_class,
    input  charge_t                               return_send_charge,

    // Stage 4: room under the release lead without the sends decided in
    // stages 3 and 4, and the counted charges of those sends, which come late
    output logic signed    [TOTAL_W:0]            room,  // release lead less total
    output logic           [TOTAL_W-1:0]          late_charge,  // sends of stage 3
    output logic           [TOTAL_W-1:0]          fresh_admit,  // admission send of stage 4
    output logic           [TOTAL_W-1:0]          fresh_return  // return send of stage 4
);

  localparam int HALF = (NUM_CLASSES + 1) / 2;
  localparam int STAGES = 4;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [TOTAL_W-1:0] total_t;

  typedef struct packed {
    logic    valid;
    group_t  group;
    class_t  cls;
    charge_t charge;
  } send_t;

  // SENDS
  // The charge reads see every send decided up to the cycle before the read.
  // The sends of the read cycle and of every later cycle up to the one before
  // the decision are added here, so each decision sees every earlier send of
  // its group. A send in the decision cycle itself is kept out by the
  // admission side, which parks instead.
  send_t  [1:0] now_send;
  send_t  [1:0] last_send;
  group_t       group_at[1:STAGES];
  class_t       cls_at[1:STAGES];

  assign now_send[0] = '{
          valid: admit_send_valid,
          group: admit_send_group,
          cls: admit_send_class,
          charge: admit_send_charge
      };
  assign now_send[1] = '{
          valid: return_send_valid,
          group: return_send_group,
          cls: return_send_class,
          charge: return_send_charge
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_send[0].valid <= 1'b0;
      last_send[1].valid <= 1'b0;
    end else begin
      last_send[0].valid <= now_send[0].valid;
      last_send[1].valid <= now_send[1].valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      last_send[s].group  <= now_send[s].group;
      last_send[s].cls    <= now_send[s].cls;
      last_send[s].charge <= now_send[s].charge;
    end
  end

  assign group_at[1] = group;
  assign cls_at[1]   = cls;

  always_ff @(posedge clk) begin
    for (int s = 2; s <= STAGES; s++) begin
      group_at[s] <= group_at[s-1];
      cls_at[s]   <= cls_at[s-1];
    end
  end

  // Charge of a send that counts for an entry of this group and class
  function automatic charge_t counted_charge(send_t send, group_t g, class_t c,
                                             logic [NUM_CLASSES-1:0] mask);
    if (send.valid && send.group == g && send.cls <= c && !mask[send.cls]) begin
      return send.charge;
    end
    return '0;
  endfunction

  total_t [STAGES:1] late;  // counted sends of the previous cycle, per stage

  always_comb begin
    for (int s = 1; s <= STAGES; s++) begin
      late[s] = TOTAL_W'(counted_charge(last_send[0], group_at[s], cls_at[s], paused))
          + TOTAL_W'(counted_charge(last_send[1], group_at[s], cls_at[s], paused));
    end
  end

  // OWED CHARGES
  // The sum over the counted classes of added less retired stays below
  // 2^SUM_W, because a group never owes more than one charge per queue, so
  // the whole sum is taken modulo 2^SUM_W in carry-save form and each class
  // needs no carry chain of its own. A retired sum enters as its complement,
  // and the ones that complete each negation are added in stage 2.
  typedef logic [$clog2(NUM_CLASSES+1)-1:0] count_t;

  logic   [NUM_CLASSES-1:0] counted;
  time_t                    offset;
  sum_t                     low_save;
  sum_t                     low_carry;
  sum_t                     high_save;
  sum_t                     high_carry;
  sum_t                     low_save_2;
  sum_t                     low_carry_2;
  sum_t                     high_save_2;
  sum_t                     high_carry_2;
  count_t                   ones;
  count_t                   ones_2;
  time_t                    base;
  total_t                   sent_2;

  function automatic void compress(input sum_t x, input sum_t y, input sum_t z, output sum_t save,
                                   output sum_t carry);
    save  = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  assign offset = eligible - now;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      counted[c] = !paused[c] && class_t'(c) <= cls;
    end
  end

  always_comb begin
    sum_t class_save;
    sum_t class_carry;
    low_save   = '0;
    low_carry  = '0;
    high_save  = '0;
    high_carry = '0;
    ones       = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (counted[c]) begin
        compress(added_admit[c], added_return[c], ~retired[c], class_save, class_carry);
        ones = ones + 1'b1;
      end else begin
        class_save  = '0;
        class_carry = '0;
      end
      if (c < HALF) begin
        compress(low_save, low_carry, class_save, low_save, low_carry);
        compress(low_save, low_carry, class_carry, low_save, low_carry);
      end else begin
        compress(high_save, high_carry, class_save, high_save, high_carry);
        compress(high_save, high_carry, class_carry, high_save, high_carry);
      end
    end
  end

  always_ff @(posedge clk) begin
    low_save_2   <= low_save;
    low_carry_2  <= low_carry;
    high_save_2  <= high_save;
    high_carry_2 <= high_carry;
    ones_2       <= ones;
    base         <= (full || offset >= AHEAD_WINDOW) ? '0 : offset;
    sent_2       <= late[1];
  end

  // OWED SUM
  sum_t   owed_next;
  sum_t   owed_3;
  time_t  base_3;
  total_t sent_3;

  always_comb begin
    sum_t save;
    sum_t carry;
    compress(low_save_2, low_carry_2, high_save_2, save, carry);
    compress(save, carry, high_carry_2, save, carry);
    compress(save, carry, sum_t'(ones_2), save, carry);
    owed_next = save + carry;
  end

  always_ff @(posedge clk) begin
    owed_3 <= owed_next;
    base_3 <= base;
    sent_3 <= sent_2 + late[2];
  end

  // TOTAL
  typedef logic signed [TOTAL_W:0] room_t;

  // The room left under the release lead is kept instead of the total, so
  // the decision needs one carry chain for the compare.
  always_ff @(posedge clk) begin
    room <= room_t'(release_lead) - room_t'(owed_3) - room_t'(base_3) - room_t'(sent_3)
        - room_t'(late[3]);
  end

  // The sends of the last two cycles arrive late, after the decisions that
  // make them. The two sends of the last cycle stay apart, because the
  // admission send is decided late in it.
  assign late_charge  = late[STAGES];
  assign fresh_admit = TOTAL_W'(counted_charge(now_send[0], group_at[STAGES], cls_at[STAGES],
                                                paused));
  assign fresh_return = TOTAL_W'(counted_charge(now_send[1], group_at[STAGES], cls_at[STAGES],
                                                 paused));

endmodule
