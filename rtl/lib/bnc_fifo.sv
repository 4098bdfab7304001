module bnc_fifo #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter bit USE_RAM = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push_valid,
    output logic o_push_ready,
    input logic [WIDTH-1:0] i_push_data,
    output logic o_pop_valid,
    input logic i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int POINTER_WIDTH = $clog2(DEPTH);
  localparam int REGISTER_BITS_MAX = 4096;
  localparam logic [COUNT_WIDTH-1:0] FULL = COUNT_WIDTH'(DEPTH);

  typedef logic [POINTER_WIDTH-1:0] pointer_t;

  function automatic pointer_t advance(input pointer_t pointer);
    return (pointer == pointer_t'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  logic push;
  logic pop;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic push_ready_r;
  logic pop_valid_r;
  logic pop_valid_nxt;

  // handshakes, held low while i_rst_n is low
  assign o_push_ready = push_ready_r & i_rst_n;
  assign o_pop_valid = pop_valid_r & i_rst_n;
  assign push = i_push_valid & o_push_ready;
  assign pop = o_pop_valid & i_pop_ready;
  assign o_count = count_r;

  // occupancy
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      push_ready_r <= 1'b1;
      pop_valid_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      push_ready_r <= count_nxt != FULL;
      pop_valid_r <= pop_valid_nxt;
    end
  end

  if (!USE_RAM) begin : g_registers
    logic [WIDTH-1:0] storage[DEPTH];
    pointer_t write_pointer_r;
    pointer_t read_pointer_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_pointer_r <= '0;
        read_pointer_r  <= '0;
      end else begin
        if (push) begin
          write_pointer_r <= advance(write_pointer_r);
        end
        if (pop) begin
          read_pointer_r <= advance(read_pointer_r);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        storage[write_pointer_r] <= i_push_data;
      end
    end

    assign pop_valid_nxt = count_nxt != '0;
    assign o_pop_data = storage[read_pointer_r];
  end else begin : g_ram
    localparam int PREFETCH_DEPTH = 3;
    localparam int PREFETCH_WIDTH = 2;
    localparam logic [PREFETCH_WIDTH:0] PREFETCH_SLOTS = PREFETCH_DEPTH[PREFETCH_WIDTH:0];

    typedef logic [PREFETCH_WIDTH-1:0] slot_t;

    function automatic slot_t advance_slot(input slot_t slot);
      return (slot == slot_t'(PREFETCH_DEPTH - 1)) ? '0 : slot + 1'b1;
    endfunction

    pointer_t write_pointer_r;
    pointer_t read_pointer_r;
    logic [COUNT_WIDTH-1:0] ram_count_r;
    logic read_pending_r;
    logic [WIDTH-1:0] ram_rdata;
    logic bypass;
    logic ram_write;
    logic ram_read;
    logic [WIDTH-1:0] prefetch[PREFETCH_DEPTH];
    slot_t prefetch_head_r;
    slot_t prefetch_tail_r;
    slot_t prefetch_count_r;
    slot_t prefetch_count_nxt;
    logic prefetch_write;
    logic [WIDTH-1:0] prefetch_wdata;
    logic [PREFETCH_WIDTH:0] prefetch_claimed;
    logic prefetch_full;

    // A push skips the RAM while nothing older is stored or in flight there.
    // Three prefetch slots keep one read in flight while the consumer pops
    // every cycle, so i_pop_ready never reaches the RAM read enable.
    assign prefetch_claimed = {1'b0, prefetch_count_r} + (PREFETCH_WIDTH + 1)'(read_pending_r);
    assign prefetch_full = prefetch_count_r == slot_t'(PREFETCH_DEPTH);
    assign bypass = push && (ram_count_r == '0) && !read_pending_r && !prefetch_full;
    assign ram_write = push & ~bypass;
    assign ram_read = (ram_count_r != '0) && (prefetch_claimed < PREFETCH_SLOTS);
    assign prefetch_write = bypass | read_pending_r;
    assign prefetch_wdata = read_pending_r ? ram_rdata : i_push_data;

    always_comb begin
      prefetch_count_nxt = prefetch_count_r;
      if (prefetch_write && !pop) begin
        prefetch_count_nxt = prefetch_count_r + 1'b1;
      end else if (pop && !prefetch_write) begin
        prefetch_count_nxt = prefetch_count_r - 1'b1;
      end
    end

    bnc_ram_1r1w #(
        .DEPTH  (DEPTH),
        .WIDTH  (WIDTH),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk(i_clk),
        .i_we(ram_write),
        .i_waddr(write_pointer_r),
        .i_wdata(i_push_data),
        .i_re(ram_read),
        .i_raddr(read_pointer_r),
        .o_rdata(ram_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_pointer_r <= '0;
        read_pointer_r <= '0;
        ram_count_r <= '0;
        read_pending_r <= 1'b0;
        prefetch_head_r <= '0;
        prefetch_tail_r <= '0;
        prefetch_count_r <= '0;
      end else begin
        if (ram_write) begin
          write_pointer_r <= advance(write_pointer_r);
        end
        if (ram_read) begin
          read_pointer_r <= advance(read_pointer_r);
        end
        if (ram_write && !ram_read) begin
          ram_count_r <= ram_count_r + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_r <= ram_count_r - 1'b1;
        end
        read_pending_r <= ram_read;
        if (pop) begin
          prefetch_head_r <= advance_slot(prefetch_head_r);
        end
        if (prefetch_write) begin
          prefetch_tail_r <= advance_slot(prefetch_tail_r);
        end
        prefetch_count_r <= prefetch_count_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (prefetch_write) begin
        prefetch[prefetch_tail_r] <= prefetch_wdata;
      end
    end

    assign pop_valid_nxt = prefetch_count_nxt != '0;
    assign o_pop_data = prefetch[prefetch_head_r];
  end

  // assertions
  if (DEPTH < 2) begin : g_depth_check
    $error("bnc_fifo needs DEPTH of at least 2");
  end

  if (!USE_RAM && WIDTH * DEPTH > REGISTER_BITS_MAX) begin : g_size_check
    $error("bnc_fifo over 4096 bits must set USE_RAM");
  end

  logic push_refused;
  logic pop_stalled;
  logic refused_r;
  logic stalled_r;
  logic [COUNT_WIDTH-1:0] count_last_r;
  logic [WIDTH-1:0] data_last_r;
  logic [COUNT_WIDTH-1:0] held;

  assign push_refused = i_rst_n & i_push_valid & ~o_push_ready & ~pop;
  assign pop_stalled  = o_pop_valid & ~i_pop_ready;

  always_ff @(posedge i_clk) begin
    refused_r <= push_refused;
    stalled_r <= pop_stalled;
    count_last_r <= count_r;
    data_last_r <= o_pop_data;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !push || count_r != FULL);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pop || count_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !refused_r || count_r == count_last_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_ready_r == (count_r != FULL));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stalled_r || o_pop_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stalled_r || o_pop_data == data_last_r);

  if (!USE_RAM) begin : g_register_checks
    logic [COUNT_WIDTH-1:0] write_count;
    logic [COUNT_WIDTH-1:0] read_count;
    logic wrapped;

    assign write_count = COUNT_WIDTH'(g_registers.write_pointer_r);
    assign read_count = COUNT_WIDTH'(g_registers.read_pointer_r);
    assign wrapped = (write_count < read_count) || (write_count == read_count && count_r == FULL);
    assign held = wrapped ? write_count + FULL - read_count : write_count - read_count;

    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_valid_r == (count_r != '0));
  end else begin : g_ram_checks
    logic prefetch_overflow;
    logic prefetch_empty;

    assign held = g_ram.ram_count_r + COUNT_WIDTH'(g_ram.read_pending_r) +
        COUNT_WIDTH'(g_ram.prefetch_count_r);
    assign prefetch_overflow = g_ram.prefetch_write && !pop && g_ram.prefetch_full;
    assign prefetch_empty = g_ram.prefetch_count_r == '0;

    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_valid_r == !prefetch_empty);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !prefetch_overflow);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == held);

endmodule
