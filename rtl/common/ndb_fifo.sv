// Synchronous show-ahead FIFO

module ndb_fifo #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 16,
    parameter  int ALMOST_FULL = DEPTH,
    localparam int CountW      = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ WIDTH-1:0] push_data,
    output logic              full,
    output logic              almost_full,
    input  logic              pop,
    output logic [ WIDTH-1:0] pop_data,
    output logic              empty,
    output logic [CountW-1:0] count
);

  localparam int FlopLimitBits = 4096;
  localparam int PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit UseRam = (WIDTH * DEPTH > FlopLimitBits);

  logic              push_ok;
  logic              pop_ok;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic              full_q;
  logic              almost_full_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Drop a push when full and a pop when empty
  assign push_ok = push && !full_q;
  assign pop_ok  = pop && !empty;

  // Track occupancy
  always_comb begin
    count_next = count_q;
    if (push_ok && !pop_ok) count_next = count_q + 1'b1;
    if (pop_ok && !push_ok) count_next = count_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q       <= '0;
      full_q        <= 1'b0;
      almost_full_q <= 1'b0;
    end else begin
      count_q       <= count_next;
      full_q        <= (count_next == CountW'(DEPTH));
      almost_full_q <= (count_next >= CountW'(ALMOST_FULL));
    end
  end

  // Refuse pushes and pops while in reset
  assign full = full_q || !rst_n;
  assign almost_full = almost_full_q || !rst_n;
  assign count = count_q;

  if (!UseRam) begin : g_flop
    logic [WIDTH-1:0] mem       [DEPTH];
    logic [ PtrW-1:0] write_ptr;
    logic [ PtrW-1:0] read_ptr;
    logic             empty_q;

    always_ff @(posedge clk) begin
      if (push_ok) mem[write_ptr] <= push_data;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
        empty_q   <= 1'b1;
      end else begin
        if (push_ok) write_ptr <= next_ptr(write_ptr);
        if (pop_ok) read_ptr <= next_ptr(read_ptr);
        empty_q <= (count_next == '0);
      end
    end

    assign empty = empty_q || !rst_n;
    // Pad the head mux to a power of two, so no select leaves the array
    logic [WIDTH-1:0] head_choice[2**PtrW];

    for (genvar i = 0; i < 2 ** PtrW; i++) begin : g_head_choice
      if (i < DEPTH) begin : g_entry
        assign head_choice[i] = mem[i];
      end else begin : g_pad
        assign head_choice[i] = '0;
      end
    end

    assign pop_data = head_choice[read_ptr];
  end else begin : g_ram
    // The RAM reads a cycle late, so a two-entry output buffer holds the
    // head and the word behind it. A push bypasses the RAM while the RAM
    // holds nothing older, landing behind a returning read if there is one.
    logic [PtrW-1:0] write_ptr;
    logic [PtrW-1:0] read_ptr;
    logic [CountW-1:0] ram_count;
    logic read_pending;
    logic ram_read;
    logic ram_write;
    logic bypass;
    logic [WIDTH-1:0] ram_rdata;
    logic [WIDTH-1:0] head_q;
    logic [WIDTH-1:0] spare_q;
    logic head_valid;
    logic spare_valid;
    logic [1:0] held;
    logic [1:0] held_after_pop;
    logic [1:0] incoming;
    logic [WIDTH-1:0] first_data;

    assign held = {1'b0, head_valid} + {1'b0, spare_valid};
    assign held_after_pop = held - {1'b0, pop_ok};

    // Bypass the RAM when nothing older sits in it and the buffer has room
    assign bypass = push_ok && (ram_count == '0) &&
        ((held_after_pop + {1'b0, read_pending}) < 2'd2);
    assign ram_write = push_ok && !bypass;

    // Read ahead while the buffer has room for the word in flight. The pop
    // feeds this enable in the same cycle, to keep one word a cycle.
    assign ram_read = rst_n && (ram_count != '0) && ((held_after_pop + {1'b0, read_pending}) < 2'd2);

    ndb_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .re   (ram_read),
        .raddr(read_ptr),
        .rdata(ram_rdata),
        .we   (ram_write),
        .waddr(write_ptr),
        .wdata(push_data)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr    <= '0;
        read_ptr     <= '0;
        ram_count    <= '0;
        read_pending <= 1'b0;
      end else begin
        if (ram_write) write_ptr <= next_ptr(write_ptr);
        if (ram_read) read_ptr <= next_ptr(read_ptr);
        if (ram_write && !ram_read) ram_count <= ram_count + 1'b1;
        if (ram_read && !ram_write) ram_count <= ram_count - 1'b1;
        read_pending <= ram_read;
      end
    end

    // Append the returning read, then the bypassed push, behind the held words
    assign incoming   = {1'b0, read_pending} + {1'b0, bypass};
    assign first_data = read_pending ? ram_rdata : push_data;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_valid  <= 1'b0;
        spare_valid <= 1'b0;
      end else begin
        case (held_after_pop)
          2'd0: begin
            head_valid  <= (incoming != 2'd0);
            spare_valid <= (incoming == 2'd2);
          end
          2'd1: begin
            head_valid  <= 1'b1;
            spare_valid <= (incoming != 2'd0);
          end
          default: begin
            head_valid  <= 1'b1;
            spare_valid <= 1'b1;
          end
        endcase
      end
    end

    always_ff @(posedge clk) begin
      case (held_after_pop)
        2'd0: begin
          head_q  <= first_data;
          spare_q <= push_data;
        end
        2'd1: begin
          if (pop_ok) head_q <= spare_q;
          spare_q <= first_data;
        end
        default: ;
      endcase
    end

    assign empty = !head_valid || !rst_n;
    assign pop_data = head_q;
  end

endmodule
