// Pointer order and command rules of a run slot ring.
module cbtm_run_ring_checker
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
#(
    parameter int POINTER_W = RING_INDEX_W + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          start,
    input logic                          finish,
    input logic                          idle,
    input logic                          pick,
    input logic                          head_valid,
    input logic                          depart,
    input logic                          rewind,
    input ring_index_t                   rewind_index,
    input logic                          read_valid,
    input logic                          read_append,
    input logic                          answered,                  // a read of two cycles ago
    input logic                          own_response,
    input logic                          more_valid,
    input logic        [            1:0] pops_open,
    input logic        [  POINTER_W-1:0] departed,
    input logic        [  POINTER_W-1:0] picked,
    input logic        [  POINTER_W-1:0] popped,
    input logic        [  POINTER_W-1:0] written,
    input logic                          store_accept,
    input ring_index_t                   store_index,
    input ring_entry_t                   store_entry,
    input logic        [RING_WINDOW-1:0] window_valid,
    input ring_entry_t                   window_entry[RING_WINDOW]
);

  typedef logic [POINTER_W-1:0] pointer_t;

  pointer_t picked_from_departed;
  pointer_t popped_from_departed;
  pointer_t written_from_departed;
  pointer_t rewind_from_departed;

  assign picked_from_departed  = picked - departed;
  assign popped_from_departed  = popped - departed;
  assign written_from_departed = written - departed;
  assign rewind_from_departed  = pointer_t'(rewind_index - ring_index_t'(departed));

  // POINTER ORDER
  assert property (@(posedge clk) disable iff (!rst_n)
      picked_from_departed <= popped_from_departed && popped_from_departed <= written_from_departed)
  else $error("run ring: pointers out of order");
  assert property (@(posedge clk) disable iff (!rst_n) written_from_departed <= pointer_t'(RING_DEPTH))
  else $error("run ring: more entries than the ring holds");

  // COMMANDS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start, finish, pick, depart, rewind}
  ))
  else $error("run ring: unknown command");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle && !pick && !depart && !rewind)
  else $error("run ring: start while the ring holds entries");
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> head_valid && !rewind)
  else $error("run ring: pick without a head");
  assert property (@(posedge clk) disable iff (!rst_n) depart |-> picked != departed && !rewind)
  else $error("run ring: departure of an entry that was not picked");
  assert property (@(posedge clk) disable iff (!rst_n)
      rewind |-> rewind_from_departed < picked_from_departed)
  else $error("run ring: rewind outside the picked entries");

  // READS AND RESPONSES
  // The store answers every read two cycles after its handshake, and the
  // direct reads rely on it.
  assert property (@(posedge clk) disable iff (!rst_n) answered |-> own_response)
  else $error("run ring: no response two cycles after a read");
  assert property (@(posedge clk) disable iff (!rst_n) own_response |-> answered)
  else $error("run ring: read response with no read two cycles before");
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_append |-> written_from_departed < pointer_t'(RING_DEPTH))
  else $error("run ring: read with the ring full");
  assert property (@(posedge clk) disable iff (!rst_n) more_valid |-> pops_open != '0)
  else $error("run ring: pop response with no pick waiting for it");

  // WINDOW AGAINST RAM WRITES
  // Every valid window entry inside the ring equals the last word written
  // for its index, so no refill of an older word is loaded over a newer one.
  ring_entry_t                  shadow       [RING_DEPTH];
  logic        [RING_DEPTH-1:0] shadow_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      shadow_valid <= '0;
    end else if (store_accept) begin
      shadow_valid[store_index] <= 1'b1;
    end
    if (store_accept) begin
      shadow[store_index] <= store_entry;
    end
  end

  for (genvar k = 0; k < RING_WINDOW; k++) begin : g_window
    pointer_t place;
    pointer_t place_from_departed;

    assign place = picked + pointer_t'(k);
    assign place_from_departed = place - departed;

    assert property (@(posedge clk) disable iff (!rst_n)
        window_valid[k] && place_from_departed < written_from_departed
        |-> shadow_valid[ring_index_t'(place)] && window_entry[k] == shadow[ring_index_t'(place)])
    else $error("run ring: window entry %0d differs from the last RAM write of its index", k);
  end

endmodule
