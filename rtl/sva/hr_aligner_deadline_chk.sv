// Aligner deadline checker

module hr_aligner_deadline_chk
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter int unsigned NUM_MMIC       = hr_pkg::NumMmic,
    parameter int unsigned DEADLINE_WIDTH = hr_pkg::StampWidth,
    parameter int unsigned TIMER_WIDTH    = 20
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Header stamps of the ports
    input logic [NUM_MMIC-1:0][StampWidth-1:0] port_stamp,

    // Pending headers
    input logic [   NUM_MMIC-1:0]                                       pend,
    input logic [   NUM_MMIC-1:0][ContextWidth-1:0]                     pend_ctx,
    input logic [   NUM_MMIC-1:0][  StampWidth-1:0]                     pend_stamp,
    input logic [   NUM_MMIC-1:0][ NumContexts-1:0][DEADLINE_WIDTH-1:0] pend_deadline,
    input logic [NumContexts-1:0][ TIMER_WIDTH-1:0]                     chirp_timeout,

    // Open slots and their deadlines
    input logic [SlotWidth-1:0]                     close_slot,
    input logic [RingSlots-1:0]                     slot_open,
    input logic [RingSlots-1:0][  ContextWidth-1:0] slot_ctx,
    input logic [RingSlots-1:0][DEADLINE_WIDTH-1:0] deadline
);

  function automatic logic stamp_before(input logic [DEADLINE_WIDTH-1:0] stamp,
                                        input logic [DEADLINE_WIDTH-1:0] reference);
    logic [DEADLINE_WIDTH-1:0] difference;
    difference = stamp - reference;
    return difference[DEADLINE_WIDTH-1];
  endfunction

  function automatic logic [SlotWidth-1:0] slot_distance(input logic [SlotWidth-1:0] slot);
    return slot >= close_slot ? slot - close_slot : slot + SlotWidth'(RingSlots) - close_slot;
  endfunction

  // Check every pending header against its port and its context's timeout
  for (genvar port = 0; port < NUM_MMIC; port++) begin : g_port
    logic [DEADLINE_WIDTH-1:0] expected;

    assign expected = DEADLINE_WIDTH'(pend_stamp[port]) +
        DEADLINE_WIDTH'(chirp_timeout[pend_ctx[port]]);

    a_pend_stamp :
    assert property (@(posedge clk) disable iff (!rst_n || discard)
                     pend[port] |-> pend_stamp[port] == port_stamp[port]);

    a_pend_deadline :
    assert property (@(posedge clk) disable iff (!rst_n || discard)
                     pend[port] |-> pend_deadline[port][pend_ctx[port]] == expected);
  end

  // Keep an older open chirp's deadline no later than a younger one's of the same frame
  // A header lowers the deadline of its own chirp and of every earlier open chirp, so the order holds.
  for (genvar slot = 0; slot < RingSlots; slot++) begin : g_slot
    for (genvar other = 0; other < RingSlots; other++) begin : g_other
      if (other != slot) begin : g_pair
        logic older;

        assign older = slot_distance(SlotWidth'(other)) < slot_distance(SlotWidth'(slot));

        a_deadline_order :
        assert property (@(posedge clk) disable iff (!rst_n || discard)
                         slot_open[slot] && slot_open[other] && older &&
                         slot_ctx[slot] == slot_ctx[other] |->
                         !stamp_before(
            deadline[slot], deadline[other]
        ));
      end
    end
  end

endmodule
