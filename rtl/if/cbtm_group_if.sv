// Dispatch to group limiter: pick-time lookup and state write-back.
interface cbtm_group_if;
  import cbtm_pkg::*;

  // Pick-time lookup, answered in pick order three cycles later
  logic     check_valid;
  group_t   check_group;
  len_t     check_wire;

  logic     rsp_valid;
  logic     rsp_enable;
  gen_t     rsp_gen;
  time_t    rsp_tau;  // a valid contract keeps tau below 2^48
  product_t rsp_sustain;  // w * I_s
  time_t    rsp_peak_ceil;  // ceil(w * I_p)
  spoint_t  rsp_s_point;  // includes every write up to the cycle before rsp_valid
  time_t    rsp_eligible;
  logic     rsp_full;  // S_g + tau_g behind now, so S_g and E_g do not count
  logic     rsp_pending;  // a commit of the group waits, so the command goes back at its load

  // Group state after a departure, written two cycles after the handshake
  logic     upd_valid;
  group_t   upd_group;
  spoint_t  upd_s_point;
  time_t    upd_eligible;
  class_t   upd_class;  // class and charge of the departed entry, retired from the group's charges
  charge_t  upd_charge;
  logic     upd_pending;  // the departed command's lookup reported a waiting commit

  modport dispatch(
      output check_valid,
      output check_group,
      output check_wire,
      input rsp_valid,
      input rsp_enable,
      input rsp_gen,
      input rsp_tau,
      input rsp_sustain,
      input rsp_peak_ceil,
      input rsp_s_point,
      input rsp_eligible,
      input rsp_full,
      input rsp_pending,
      output upd_valid,
      output upd_group,
      output upd_s_point,
      output upd_eligible,
      output upd_class,
      output upd_charge,
      output upd_pending
  );
  modport group(
      input check_valid,
      input check_group,
      input check_wire,
      output rsp_valid,
      output rsp_enable,
      output rsp_gen,
      output rsp_tau,
      output rsp_sustain,
      output rsp_peak_ceil,
      output rsp_s_point,
      output rsp_eligible,
      output rsp_full,
      output rsp_pending,
      input upd_valid,
      input upd_group,
      input upd_s_point,
      input upd_eligible,
      input upd_class,
      input upd_charge,
      input upd_pending
  );
  modport monitor(
      input check_valid,
      input check_group,
      input check_wire,
      input rsp_valid,
      input rsp_enable,
      input rsp_gen,
      input rsp_tau,
      input rsp_sustain,
      input rsp_peak_ceil,
      input rsp_s_point,
      input rsp_eligible,
      input rsp_full,
      input rsp_pending,
      input upd_valid,
      input upd_group,
      input upd_s_point,
      input upd_eligible,
      input upd_class,
      input upd_charge,
      input upd_pending
  );
endinterface
