// Memory port cover points

module hr_mem_port_cover
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         abort_active,
    input logic [ReadCountWidth-1:0]                    reads_outstanding,
    input logic                                         write_error_valid,
    input logic [       NumTags-1:0]                    tag_open,
    input logic [       NumTags-1:0][TagCountWidth-1:0] tag_count,
    input logic [       NumTags-1:0]                    tag_closed,
    input logic [       NumTags-1:0]                    tag_readable
);

  logic [NumTags-1:0] tag_empty;
  logic [NumTags-1:0] tag_written_q;
  logic [NumTags-1:0] tag_empty_q;
  logic [NumTags-1:0] tag_closed_q;
  logic [NumTags-1:0] tag_readable_q;
  logic [NumTags-1:0] readable_at_close;
  logic [NumTags-1:0] readable_at_response;

  // Mark each tag that had writes outstanding since its open
  always_comb begin
    for (int tag = 0; tag < NumTags; tag++) begin
      tag_empty[tag] = tag_count[tag] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_written_q  <= '0;
      tag_empty_q    <= '1;
      tag_closed_q   <= '0;
      tag_readable_q <= '0;
    end else begin
      tag_written_q  <= (tag_written_q | ~tag_empty) & ~tag_open;
      tag_empty_q    <= tag_empty;
      tag_closed_q   <= tag_closed;
      tag_readable_q <= tag_readable;
    end
  end

  // Split each rise of a readable bit by the event that caused it
  assign readable_at_close = tag_readable & ~tag_readable_q & tag_empty_q & ~tag_closed_q &
      tag_written_q;
  assign readable_at_response = tag_readable & ~tag_readable_q & tag_closed_q & ~tag_empty_q;

  // A tag whose writes all returned before its close, readable only at the close
  c_tag_readable_at_close :
  cover property (@(posedge clk) disable iff (!rst_n) |readable_at_close);

  // A closed tag readable at its last write response
  c_tag_readable_at_response :
  cover property (@(posedge clk) disable iff (!rst_n) |readable_at_response);

  // Abort while reads are outstanding
  c_abort_reads_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) abort_active && reads_outstanding != '0);

  // An error response to a write
  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) write_error_valid);

endmodule
