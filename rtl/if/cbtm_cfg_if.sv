// Register block to units: global settings, commits, status.
interface cbtm_cfg_if;
  import cbtm_pkg::*;

  global_cfg_t   global_cfg;
  logic          sys_ready;  // every unit has finished its init sweep

  // Descriptor store limits
  logic          desc_commit_valid;
  logic          desc_commit_ready;
  desc_commit_t  desc_commit;

  // Queue contract
  logic          queue_commit_valid;
  logic          queue_commit_ready;
  queue_commit_t queue_commit;

  // Group contract
  logic          group_commit_valid;
  logic          group_commit_ready;
  group_commit_t group_commit;

  // Queue status read
  logic          queue_status_req;
  queue_t        queue_status_queue;
  logic          queue_status_valid;
  logic          queue_status_pending;
  gen_t          queue_status_gen;

  // Group status read
  logic          group_status_req;
  group_t        group_status_group;
  logic          group_status_valid;
  logic          group_status_pending;
  gen_t          group_status_gen;

  // Unit status
  logic          desc_init_done;
  logic          qstate_init_done;
  logic          group_init_done;
  count_t        desc_in_use;
  logic          reject_event;
  logic          late_event;

  modport regs(
      output global_cfg, input sys_ready,
      output desc_commit_valid, output desc_commit, input desc_commit_ready,
      output queue_commit_valid, output queue_commit, input queue_commit_ready,
      output group_commit_valid, output group_commit, input group_commit_ready,
      output queue_status_req, output queue_status_queue,
      input queue_status_valid, input queue_status_pending, input queue_status_gen,
      output group_status_req, output group_status_group,
      input group_status_valid, input group_status_pending, input group_status_gen,
      input desc_in_use, input reject_event, input late_event
  );
  modport desc(
      input global_cfg, input sys_ready,
      input desc_commit_valid, input desc_commit, output desc_commit_ready,
      output desc_init_done, output desc_in_use, output reject_event
  );
  modport qstate(
      input global_cfg, input sys_ready,
      input queue_commit_valid, input queue_commit, output queue_commit_ready,
      input queue_status_req, input queue_status_queue,
      output queue_status_valid, output queue_status_pending, output queue_status_gen,
      output qstate_init_done, output late_event
  );
  modport group(
      input global_cfg, input sys_ready,
      input group_commit_valid, input group_commit, output group_commit_ready,
      input group_status_req, input group_status_group,
      output group_status_valid, output group_status_pending, output group_status_gen,
      output group_init_done
  );
  modport user(input global_cfg, input sys_ready);
  modport dispatch(
      input global_cfg, input sys_ready, input queue_commit_valid, input queue_commit,
      input group_commit_valid, input group_commit
  );
  modport top(
      output sys_ready, input desc_init_done, input qstate_init_done, input group_init_done
  );
endinterface
