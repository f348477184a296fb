// Doppler window table

module hr_doppler_window
  import hr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          table_req_valid,
    output logic                          table_req_ready,
    // Requests arrive decoded to this table, so the table field is not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  table_req_t                    table_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          table_rsp_valid,
    output logic       [ApbDataWidth-1:0] table_rsp_data,
    input  logic                          cfg_bank,
    input  logic                          feeder_read_enable,
    input  logic       [DopplerWidth-1:0] feeder_read_index,
    input  logic                          feeder_read_hold,
    output logic                          window_feeder_blocked,
    output logic       [ SampleWidth-1:0] window_feeder_value
);

  localparam int unsigned Entries = DopplerLenMax;
  localparam int unsigned Banks = 2;
  localparam int unsigned AddressWidth = $clog2(Banks * Entries);

  logic                    table_read;
  logic                    table_write;
  logic                    table_read_grant;
  logic                    awake_q;
  logic                    rsp_pending_q;
  logic                    rsp_valid_q;
  logic [ApbDataWidth-1:0] rsp_data_q;
  logic                    read_enable;
  logic [AddressWidth-1:0] read_address;
  logic [ SampleWidth-1:0] read_data;

  // Give table reads the read port between feeder reads
  // The feeder stops issuing while a read waits, and the grant also waits while a feeder read
  // is held at the RAM output, because a table read would overwrite it.
  assign table_read = awake_q && table_req_valid && !table_req.write;
  assign table_write = awake_q && table_req_valid && table_req.write;
  assign table_read_grant = table_read && !feeder_read_hold;
  assign table_req_ready = awake_q && (table_req.write || !feeder_read_hold);
  assign window_feeder_blocked = table_read;

  // Keep both banks in one RAM, four samples to a register file word
  // The bank is the top address bit, and the feeder never reads the bank being written.
  assign read_enable = table_read_grant || feeder_read_enable;
  assign read_address = table_read_grant ? {table_req.bank, DopplerWidth'(table_req.index)} :
      {cfg_bank, feeder_read_index};

  hr_ram_1r1w_packed #(
      .WIDTH(SampleWidth),
      .DEPTH(Banks * Entries),
      .PACK (4)
  ) u_ram (
      .clk          (clk),
      .write_enable (table_write),
      .write_address({table_req.bank, DopplerWidth'(table_req.index)}),
      .write_data   (table_req.data[SampleWidth-1:0]),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

  assign window_feeder_value = read_data;

  // Return table reads two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q       <= 1'b0;
      rsp_pending_q <= 1'b0;
      rsp_valid_q   <= 1'b0;
    end else begin
      awake_q       <= 1'b1;
      rsp_pending_q <= table_read_grant;
      rsp_valid_q   <= rsp_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_pending_q) begin
      rsp_data_q <= ApbDataWidth'(read_data);
    end
  end

  assign table_rsp_valid = rsp_valid_q;
  assign table_rsp_data  = rsp_data_q;

endmodule
