module tb_lib_ram_lane #(
    parameter bit TWO_PORT = 1'b0,
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter bit OUT_REG = 1'b0,
    parameter bit ALWAYS_MACROS = 1'b0,
    parameter int CYCLES = 20_000,
    parameter bit [31:0] SEED = 32'h1
) (
    input  logic i_clk,
    output bit   o_done
);

  localparam int ADDRESS_WIDTH = $clog2(DEPTH);
  localparam int WORDS = (WIDTH + 31) / 32;

  typedef logic [ADDRESS_WIDTH-1:0] address_t;
  typedef logic [WIDTH-1:0] data_t;

  logic en = 1'b0;
  logic we = 1'b0;
  logic re = 1'b0;
  address_t addr = '0;
  address_t raddr = '0;
  data_t wdata = '0;
  data_t rdata;

  // model
  data_t shadow[DEPTH];
  bit written[DEPTH];
  data_t stage;
  bit stage_known = 1'b0;
  data_t out;
  bit out_known = 1'b0;
  bit read_delayed = 1'b0;

  int cycle = 0;
  int compared = 0;
  int collisions = 0;
  bit [31:0] random_state = SEED;

  if (TWO_PORT) begin : g_two_port
    bnc_ram_1r1w #(
        .DEPTH        (DEPTH),
        .WIDTH        (WIDTH),
        .OUT_REG      (OUT_REG),
        .ALWAYS_MACROS(ALWAYS_MACROS)
    ) u_dut (
        .i_clk(i_clk),
        .i_we(we),
        .i_waddr(addr),
        .i_wdata(wdata),
        .i_re(re),
        .i_raddr(raddr),
        .o_rdata(rdata)
    );
  end else begin : g_one_port
    bnc_ram_1p #(
        .DEPTH  (DEPTH),
        .WIDTH  (WIDTH),
        .OUT_REG(OUT_REG)
    ) u_dut (
        .i_clk(i_clk),
        .i_en(en),
        .i_we(we),
        .i_addr(addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );
  end

  function automatic bit [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic data_t random_data();
    data_t value = '0;
    for (int word = 0; word < WORDS; word++) begin
      value = (value << 32) | data_t'(next_random());
    end
    return value;
  endfunction

  // pick an address, often from a small window so reads meet recent writes
  function automatic address_t random_address();
    int limit;
    limit = (next_random() % 2 == 0) ? 4 : DEPTH;
    return address_t'(next_random() % limit);
  endfunction

  always @(posedge i_clk) begin
    data_t visible;
    bit visible_known;
    bit read;
    address_t read_address;
    address_t next_address;

    // compare
    visible = OUT_REG ? out : stage;
    visible_known = OUT_REG ? out_known : stage_known;
    if (visible_known) begin
      if (rdata !== visible) begin
        $fatal(1, "%s depth %0d out_reg %0d cycle %0d: read %h, expected %h",
               TWO_PORT ? "1r1w" : "1p", DEPTH, OUT_REG, cycle, rdata, visible);
      end
      compared++;
    end

    // model update, reads see the array before this cycle's write
    read = TWO_PORT ? re : (en && !we);
    read_address = TWO_PORT ? raddr : addr;
    if (OUT_REG && read_delayed) begin
      out = stage;
      out_known = stage_known;
    end
    read_delayed = read;
    if (read) begin
      stage = shadow[read_address];
      stage_known = written[read_address];
    end
    if (we && (TWO_PORT || en)) begin
      if (TWO_PORT && re && raddr == addr) begin
        collisions++;
      end
      shadow[addr]  = wdata;
      written[addr] = 1'b1;
    end

    // next access: a write sweep first, then random traffic
    cycle <= cycle + 1;
    wdata <= random_data();
    if (cycle < DEPTH) begin
      en   <= 1'b1;
      we   <= 1'b1;
      re   <= 1'b0;
      addr <= address_t'(cycle);
    end else if (cycle < CYCLES) begin
      en <= (next_random() % 4) != 0;
      we <= (next_random() % 3) == 0;
      re <= (next_random() % 4) != 0;
      next_address = random_address();
      addr  <= next_address;
      raddr <= (next_random() % 4 == 0) ? random_address() : next_address;
    end else begin
      en <= 1'b0;
      we <= 1'b0;
      re <= 1'b0;
      if (cycle == CYCLES + 4) begin
        if (compared < CYCLES / 2 || (TWO_PORT && collisions < CYCLES / 50)) begin
          $fatal(1, "too few checks: %0d compares, %0d collisions", compared, collisions);
        end
        if (TWO_PORT) begin
          $display("1r1w depth %0d width %0d out_reg %0d: %0d compares, %0d same-address reads",
                   DEPTH, WIDTH, OUT_REG, compared, collisions);
        end else begin
          $display("1p depth %0d width %0d out_reg %0d: %0d compares", DEPTH, WIDTH, OUT_REG,
                   compared);
        end
        o_done <= 1'b1;
      end
    end
  end

endmodule
