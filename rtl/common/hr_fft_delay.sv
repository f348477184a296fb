// FFT feedback delay line

module hr_fft_delay #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned WIDTH = 48
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             enable,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data
);

  // Lines of 8 words and more sit in RAM behind a short prefetch queue
  localparam int unsigned RamMinDepth = 8;

  if (DEPTH < RamMinDepth) begin : g_flops
    // The head register counts toward the capacity, so the store holds DEPTH
    // entries (two at least to keep the pointers one bit wide or more).
    localparam int unsigned StoreDepth = (DEPTH < 2) ? 2 : DEPTH;
    localparam int unsigned PointerWidth = $clog2(StoreDepth);
    localparam int unsigned CountWidth = $clog2(StoreDepth + 1);
    localparam logic [PointerWidth-1:0] PointerLast = PointerWidth'(StoreDepth - 1);

    logic [       WIDTH-1:0] store_q         [StoreDepth];
    logic [PointerWidth-1:0] write_pointer_q;
    logic [PointerWidth-1:0] read_pointer_q;
    logic [  CountWidth-1:0] store_count_q;
    logic                    head_valid_q;
    logic [       WIDTH-1:0] head_data_q;
    logic                    store_empty;
    logic                    head_free;
    logic                    store_to_head;
    logic                    push_to_head;
    logic                    push_to_store;

    assign store_empty = (store_count_q == '0);
    assign head_free = pop || !head_valid_q;
    assign store_to_head = head_free && !store_empty;
    assign push_to_head = head_free && store_empty && push;
    assign push_to_store = push && !push_to_head;

    // Track store pointers and fill
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        store_count_q   <= '0;
      end else if (clear) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        store_count_q   <= '0;
      end else if (enable) begin
        if (push_to_store) begin
          write_pointer_q <= (write_pointer_q == PointerLast) ? '0 : write_pointer_q + 1'b1;
        end
        if (store_to_head) begin
          read_pointer_q <= (read_pointer_q == PointerLast) ? '0 : read_pointer_q + 1'b1;
        end
        if (push_to_store && !store_to_head) begin
          store_count_q <= store_count_q + 1'b1;
        end else if (store_to_head && !push_to_store) begin
          store_count_q <= store_count_q - 1'b1;
        end
      end
    end

    // Write the store
    always_ff @(posedge clk) begin
      if (enable && push_to_store) begin
        store_q[write_pointer_q] <= push_data;
      end
    end

    // Refill the head register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
      end else if (clear) begin
        head_valid_q <= 1'b0;
      end else if (enable && head_free) begin
        head_valid_q <= store_to_head || push_to_head;
      end
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        if (store_to_head) begin
          head_data_q <= store_q[read_pointer_q];
        end else if (push_to_head) begin
          head_data_q <= push_data;
        end
      end
    end

    assign head_valid = head_valid_q;
    assign head_data  = head_data_q;

  end else begin : g_ram
    // A word reaches the head four cycles after its push at the earliest,
    // half the shortest line placed here. The read is issued against the fill
    // after this cycle's pop, so two prefetch entries keep one pop per cycle.
    localparam int unsigned PointerWidth = $clog2(DEPTH);
    localparam int unsigned CountWidth = $clog2(DEPTH + 1);
    localparam int unsigned PrefetchDepth = 2;
    localparam int unsigned PrefetchPointerWidth = $clog2(PrefetchDepth);

    logic                            push_q;
    logic [               WIDTH-1:0] push_data_q;
    logic [        PointerWidth-1:0] write_pointer_q;
    logic [        PointerWidth-1:0] read_pointer_q;
    logic [          CountWidth-1:0] stored_q;
    logic                            read_issue;
    logic                            read_pending_q;
    logic [               WIDTH-1:0] ram_read_data;
    logic [               WIDTH-1:0] prefetch_q         [PrefetchDepth];
    logic [PrefetchPointerWidth-1:0] prefetch_write_q;
    logic [PrefetchPointerWidth-1:0] prefetch_read_q;
    logic [  PrefetchPointerWidth:0] prefetch_count_q;
    logic                            prefetch_push;
    logic                            prefetch_pop;
    logic [  PrefetchPointerWidth:0] prefetch_after_pop;

    // Register the push ahead of the RAM to keep the butterfly off the write port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        push_q <= 1'b0;
      end else if (clear) begin
        push_q <= 1'b0;
      end else if (enable) begin
        push_q <= push;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && push) begin
        push_data_q <= push_data;
      end
    end

    // Read when the prefetch queue has room for the word
    assign prefetch_push = enable && read_pending_q;
    assign prefetch_pop = enable && pop;
    assign prefetch_after_pop = prefetch_count_q - (PrefetchPointerWidth + 1)'(prefetch_pop) +
        (PrefetchPointerWidth + 1)'(read_pending_q);
    assign read_issue = enable && (stored_q != '0) &&
        (prefetch_after_pop < (PrefetchPointerWidth + 1)'(PrefetchDepth));

    // Move RAM pointers and counts
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
        read_pointer_q <= '0;
        stored_q <= '0;
        read_pending_q <= 1'b0;
      end else if (clear) begin
        write_pointer_q <= '0;
        read_pointer_q <= '0;
        stored_q <= '0;
        read_pending_q <= 1'b0;
      end else if (enable) begin
        if (push_q) begin
          write_pointer_q <= write_pointer_q + 1'b1;
        end
        if (read_issue) begin
          read_pointer_q <= read_pointer_q + 1'b1;
        end
        if (push_q && !read_issue) begin
          stored_q <= stored_q + 1'b1;
        end else if (read_issue && !push_q) begin
          stored_q <= stored_q - 1'b1;
        end
        read_pending_q <= read_issue;
      end
    end

    // Store the line
    // A word is read only once it counts as stored, one cycle after its write,
    // so a read never addresses the word being written. Every line here goes
    // into macros, even below the usual flop limit, because an 8 x 48 line in
    // one register file is smaller than in flops with its read multiplexer.
    hr_ram_1r1w #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_BITS_MAX(0)
    ) u_ram (
        .clk          (clk),
        .write_enable (enable && push_q),
        .write_address(write_pointer_q),
        .write_data   (push_data_q),
        .read_enable  (read_issue),
        .read_address (read_pointer_q),
        .read_data    (ram_read_data)
    );

    // Queue read words at the head
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetch_write_q <= '0;
        prefetch_read_q  <= '0;
        prefetch_count_q <= '0;
      end else if (clear) begin
        prefetch_write_q <= '0;
        prefetch_read_q  <= '0;
        prefetch_count_q <= '0;
      end else begin
        if (prefetch_push) begin
          prefetch_write_q <= prefetch_write_q + 1'b1;
        end
        if (prefetch_pop) begin
          prefetch_read_q <= prefetch_read_q + 1'b1;
        end
        if (prefetch_push && !prefetch_pop) begin
          prefetch_count_q <= prefetch_count_q + 1'b1;
        end else if (prefetch_pop && !prefetch_push) begin
          prefetch_count_q <= prefetch_count_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (prefetch_push) begin
        prefetch_q[prefetch_write_q] <= ram_read_data;
      end
    end

    assign head_valid = (prefetch_count_q != '0);
    assign head_data  = prefetch_q[prefetch_read_q];
  end

endmodule
