// Chirp aligner checker

module hr_aligner_chk
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter  int unsigned NUM_MMIC        = hr_pkg::NumMmic,
    parameter  int unsigned BANK_ADDR_WIDTH = 11,
    localparam int unsigned OpenCountWidth  = 2,
    localparam int unsigned LaneFillWidth   = 3,
    localparam int unsigned QueueFillWidth  = 3
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Block ports
    input logic       [NumContexts-1:0]                 ctx_open_pulse,
    input logic       [   NUM_MMIC-1:0]                 frag_valid,
    input frag_beat_t [   NUM_MMIC-1:0]                 frag_beat,
    input logic       [   NUM_MMIC-1:0][StampWidth-1:0] frag_oldest_stamp,
    input logic       [   NumLanes-1:0]                 lane_valid,
    input lane_t      [   NumLanes-1:0]                 lane_data,
    input logic                                         map_write_valid,
    input logic                                         chirp_closed,
    input logic                                         chirp_missing,
    input logic                                         chirp_empty,
    input logic       [    MmicWidth:0]                 missing_count,

    // Ring traffic
    input logic [NUM_MMIC-1:0]                      port_bank_write,
    input logic [NUM_MMIC-1:0][BANK_ADDR_WIDTH-1:0] port_bank_address,
    input logic [NUM_MMIC-1:0]                      lane_bank_read,
    input logic [NUM_MMIC-1:0][BANK_ADDR_WIDTH-1:0] lane_bank_address,
    input logic [NUM_MMIC-1:0]                      bank_lane_grant,

    // Event builder state
    input logic [OpenCountWidth-1:0] open_count,
    input logic [     RingSlots-1:0] slot_busy,
    input logic [     RingSlots-1:0] slot_open,
    input logic                      builder_readout_valid,
    input logic                      builder_readout_ready,
    input logic                      readout_builder_free,
    input logic [     SlotWidth-1:0] readout_builder_free_slot,
    input logic [      NumLanes-1:0] readout_lane_start,
    input logic [      NumLanes-1:0] lane_readout_ready,
    input logic                      walk_valid,
    input logic [    ChirpWidth-1:0] walk_chirp,
    input logic                      head_valid,
    input logic [    ChirpWidth-1:0] head_chirp,
    input logic                      cur_valid,
    input logic [    ChirpWidth-1:0] close_chirp,
    input logic [    ChirpWidth-1:0] close_last,

    // Queue fills
    input logic [      NumLanes-1:0][LaneFillWidth-1:0] lane_fill,
    input logic [      NumLanes-1:0][LaneFillWidth-1:0] lane_reserved,
    input logic [QueueFillWidth-1:0]                    queue_fill,

    // Arrival offsets and logs
    input logic                     offset_valid,
    input logic [NUM_MMIC-1:0]      offset_joined,
    input logic [NUM_MMIC-1:0]      close_joined,
    input logic [NUM_MMIC-1:0][4:0] arrival_pointer,

    // Late fragments found at a header decision and owed by a close
    input logic [NUM_MMIC-1:0] late_decided,
    input logic [NUM_MMIC-1:0] late_owed
);

  localparam int unsigned SlotLow = BANK_ADDR_WIDTH - SlotWidth;

  for (genvar port = 0; port < NUM_MMIC; port++) begin : g_port
    // Offer no beat stamped before the bound the ingress gives
    logic [StampWidth-1:0] stamp_margin;
    assign stamp_margin = frag_beat[port].stamp - frag_oldest_stamp[port];

    property p_frag_stamp_bound;
      @(posedge clk) disable iff (!rst_n || discard) frag_valid[port] |-> !stamp_margin[StampWidth-1];
    endproperty
    a_frag_stamp_bound :
    assert property (p_frag_stamp_bound)
    else $error("port %0d offers a beat stamped before its oldest-stamp bound", port);

    // Write only into open chirps
    property p_write_open;
      @(posedge clk) disable iff (!rst_n)
          port_bank_write[port] |-> slot_open[port_bank_address[port][SlotLow+:SlotWidth]];
    endproperty
    a_write_open :
    assert property (p_write_open);

    // Read only closed chirps still held for readout
    property p_read_closed;
      @(posedge clk) disable iff (!rst_n)
          bank_lane_grant[port] |-> slot_busy[lane_bank_address[port][SlotLow+:SlotWidth]] &&
          !slot_open[lane_bank_address[port][SlotLow+:SlotWidth]];
    endproperty
    a_read_closed :
    assert property (p_read_closed);

    // Grant a read only without a write
    property p_grant_exclusive;
      @(posedge clk) disable iff (!rst_n)
          bank_lane_grant[port] |-> lane_bank_read[port] && !port_bank_write[port];
    endproperty
    a_grant_exclusive :
    assert property (p_grant_exclusive);
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    // Mark channel edges on samples only
    property p_marker_edges;
      @(posedge clk) disable iff (!rst_n)
          lane_valid[lane] && lane_data[lane].kind != LaneSample |->
          !lane_data[lane].first && !lane_data[lane].last;
    endproperty
    a_marker_edges :
    assert property (p_marker_edges);

    property p_first_index;
      @(posedge clk) disable iff (!rst_n)
          lane_valid[lane] && lane_data[lane].first |-> lane_data[lane].index == '0;
    endproperty
    a_first_index :
    assert property (p_first_index);

    // Keep word queues within their depth
    property p_lane_fill;
      @(posedge clk) disable iff (!rst_n)
          lane_fill[lane] <= lane_reserved[lane] && lane_reserved[lane] <= LaneFillWidth'(4);
    endproperty
    a_lane_fill :
    assert property (p_lane_fill);
  end

  // Open at most one context per cycle
  property p_one_open;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        ctx_open_pulse
    );
  endproperty
  a_one_open :
  assert property (p_one_open);

  // Keep the open window consistent with the slots
  property p_open_window;
    @(posedge clk) disable iff (!rst_n) $countones(
        slot_open
    ) == 32'(open_count) && (slot_open & ~slot_busy) == '0;
  endproperty
  a_open_window :
  assert property (p_open_window);

  // Close into a queue with room, and release only slots that were closed
  property p_close_room;
    @(posedge clk) disable iff (!rst_n) builder_readout_valid |-> builder_readout_ready;
  endproperty
  a_close_room :
  assert property (p_close_room);

  property p_queue_fill;
    @(posedge clk) disable iff (!rst_n) queue_fill <= QueueFillWidth'(4);
  endproperty
  a_queue_fill :
  assert property (p_queue_fill);

  property p_free_closed;
    @(posedge clk) disable iff (!rst_n)
        readout_builder_free |-> slot_busy[readout_builder_free_slot] &&
        !slot_open[readout_builder_free_slot];
  endproperty
  a_free_closed :
  assert property (p_free_closed);

  // Start lane jobs together and only on lanes that finish their last job
  property p_lane_start;
    @(posedge clk) disable iff (!rst_n)
        (readout_lane_start != '0) |-> (&readout_lane_start) && (&lane_readout_ready);
  endproperty
  a_lane_start :
  assert property (p_lane_start);

  // Never walk past a queued chirp of the same frame
  property p_walk_behind;
    @(posedge clk) disable iff (!rst_n) walk_valid && head_valid |-> walk_chirp <= head_chirp;
  endproperty
  a_walk_behind :
  assert property (p_walk_behind);

  // Stay inside the frame being closed
  property p_close_in_frame;
    @(posedge clk) disable iff (!rst_n) cur_valid |-> close_chirp <= close_last;
  endproperty
  a_close_in_frame :
  assert property (p_close_in_frame);

  // Report every close once, with consistent counts
  property p_close_write;
    @(posedge clk) disable iff (!rst_n) chirp_closed == map_write_valid;
  endproperty
  a_close_write :
  assert property (p_close_write);

  property p_empty_missing;
    @(posedge clk) disable iff (!rst_n) chirp_empty |-> chirp_missing;
  endproperty
  a_empty_missing :
  assert property (p_empty_missing);

  property p_missing_count;
    @(posedge clk) disable iff (!rst_n)
        chirp_closed |-> (chirp_missing == (missing_count != '0)) &&
        missing_count <= (MmicWidth + 1)'(NUM_MMIC);
  endproperty
  a_missing_count :
  assert property (p_missing_count);

  property p_missing_closed;
    @(posedge clk) disable iff (!rst_n) chirp_missing |-> chirp_closed;
  endproperty
  a_missing_closed :
  assert property (p_missing_closed);

  // Do nothing but drain while discarding
  property p_discard_quiet;
    @(posedge clk) disable iff (!rst_n) discard |=> !map_write_valid && !builder_readout_valid;
  endproperty
  a_discard_quiet :
  assert property (p_discard_quiet);

  // Offsets follow a close that had joined headers, and each log takes one entry per offset
  a_offset_joined :
  assert property (@(posedge clk) disable iff (!rst_n) offset_valid |-> offset_joined != '0)
  else $error("offset reported without a joined header");

  a_offset_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) offset_valid |-> $past(
      chirp_closed && close_joined != '0, 2
  ))
  else $error("offset reported without a close two cycles earlier");

  a_joined_at_close :
  assert property (@(posedge clk) disable iff (!rst_n) close_joined != '0 |-> chirp_closed)
  else $error("joined headers reported outside a close");

  // Never owe a late pulse on a port whose header is found late in the same cycle
  a_late_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (late_decided & late_owed) == '0)
  else $error("late pulse owed by a close lost to a late header");

  for (genvar port = 0; port < NUM_MMIC; port++) begin : g_arrival
    a_arrival_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n, 2
    ) |-> arrival_pointer[port][3:0] == $past(
        arrival_pointer[port][3:0]
    ) + 4'($past(
        offset_valid && offset_joined[port], 2
    )))
    else $error("arrival-time log pointer of port %0d moved without an offset", port);
  end

endmodule
