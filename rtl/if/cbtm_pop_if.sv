// Head pop and release, and descriptor read-ahead, dispatch to descriptor store.
interface cbtm_pop_if;
  import cbtm_pkg::*;

`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  // Head requests
  logic      req_valid;
  logic      req_ready;
  logic      head_stall;  // no POP_HEAD is offered in this cycle
  pop_kind_e req_kind;
  queue_t    req_queue;
  desc_t     req_link;  // RELEASE: the new head

  // Head responses, two cycles after the request
  logic      rsp_valid;  // no backpressure, the client reserves room
  pop_rsp_t  rsp;  // record fields only for POP_HEAD
  logic      rsp_released;
  desc_t     rsp_link;  // new head, valid when rsp.last is clear
  more_t     rsp_more;  // depth after the request

  // Read-ahead, taken in a cycle without a POP_HEAD request, and in the
  // cycle after an urgent read waited, which head_stall keeps free of them
  logic        read_valid;
  logic        read_urgent;  // the slot is short of entries
  logic        read_ready;
  run_slot_t   read_slot;
  run_number_t read_run;
  desc_t       read_desc;
  more_t       read_behind;  // descriptors the client knows to be behind read_desc
  logic        read_rsp_valid;  // no backpressure
  read_rsp_t   read_rsp;
`pragma diagnostic pop

  modport client(
      output req_valid, output req_kind, output req_queue, output req_link, input req_ready,
      input head_stall,
      input rsp_valid, input rsp, input rsp_released, input rsp_link, input rsp_more,
      output read_valid, output read_urgent, output read_slot, output read_run, output read_desc,
      output read_behind, input read_ready,
      input read_rsp_valid, input read_rsp
  );
  modport server(
      input req_valid, input req_kind, input req_queue, input req_link, output req_ready,
      output head_stall,
      output rsp_valid, output rsp, output rsp_released, output rsp_link, output rsp_more,
      input read_valid, input read_urgent, input read_slot, input read_run, input read_desc,
      input read_behind, output read_ready,
      output read_rsp_valid, output read_rsp
  );
  modport monitor(
      input req_valid, input req_kind, input req_queue, input req_link, input req_ready,
      input head_stall,
      input rsp_valid, input rsp, input rsp_released, input rsp_link, input rsp_more,
      input read_valid, input read_urgent, input read_slot, input read_run, input read_desc,
      input read_behind, input read_ready,
      input read_rsp_valid, input read_rsp
  );
endinterface
