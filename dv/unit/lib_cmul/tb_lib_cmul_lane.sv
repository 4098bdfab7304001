module tb_lib_cmul_lane #(
    parameter int A_WIDTH = 18,
    parameter int B_WIDTH = 18,
    parameter int OUT_WIDTH = 18,
    parameter int SHIFT = 17,
    parameter int INDEX = 0,
    parameter bit [31:0] SEED = 32'h1
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  string i_outdir,
    output bit    o_done
);

  localparam int LATENCY = 2;

  typedef struct {
    longint a_re;
    longint a_im;
    longint b_re;
    longint b_im;
    bit     conj;
    longint out_re;
    longint out_im;
  } vector_t;

  typedef struct {
    int index;
    int issued;
  } pending_t;

  logic valid = 1'b0;
  logic signed [A_WIDTH-1:0] a_re = '0;
  logic signed [A_WIDTH-1:0] a_im = '0;
  logic signed [B_WIDTH-1:0] b_re = '0;
  logic signed [B_WIDTH-1:0] b_im = '0;
  logic conj = 1'b0;
  logic out_valid;
  logic signed [OUT_WIDTH-1:0] out_re;
  logic signed [OUT_WIDTH-1:0] out_im;

  vector_t vectors[];
  pending_t pending[$];
  int next_vector = 0;
  int cycle = 0;
  int checked = 0;
  int dropped = 0;
  bit loaded = 1'b0;
  bit started = 1'b0;
  bit [31:0] random_state = SEED;

  bnc_cmul #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(B_WIDTH),
      .OUT_WIDTH(OUT_WIDTH),
      .SHIFT(SHIFT)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid),
      .i_a_re(a_re),
      .i_a_im(a_im),
      .i_b_re(b_re),
      .i_b_im(b_im),
      .i_conj_b(conj),
      .o_valid(out_valid),
      .o_re(out_re),
      .o_im(out_im)
  );

  function automatic bit [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  initial begin
    int file;
    int count;
    int fields;

    #1;
    file = $fopen($sformatf("%s/cmul_%0d.txt", i_outdir, INDEX), "r");
    if (file == 0) begin
      $fatal(1, "cannot open cmul_%0d.txt", INDEX);
    end
    fields  = $fscanf(file, "%d", count);
    vectors = new[count];
    foreach (vectors[index]) begin
      fields = $fscanf(
          file,
          "%d %d %d %d %d %d %d",
          vectors[index].a_re,
          vectors[index].a_im,
          vectors[index].b_re,
          vectors[index].b_im,
          vectors[index].conj,
          vectors[index].out_re,
          vectors[index].out_im
      );
      if (fields != 7) begin
        $fatal(1, "cmul_%0d.txt: bad line %0d", INDEX, index);
      end
    end
    $fclose(file);
    loaded = 1'b1;
  end

  always @(posedge i_clk) begin
    pending_t head;

    cycle <= cycle + 1;

    // outputs
    if (!i_rst_n) begin
      dropped += pending.size();
      pending.delete();
    end else if (out_valid) begin
      if (pending.size() == 0) begin
        $fatal(1, "cmul %0d: result without an input", INDEX);
      end
      head = pending.pop_front();
      if (cycle != head.issued + LATENCY) begin
        $fatal(1, "cmul %0d: latency %0d", INDEX, cycle - head.issued);
      end
      if (longint'(out_re) != vectors[head.index].out_re ||
          longint'(out_im) != vectors[head.index].out_im) begin
        $fatal(1, "cmul %0d vector %0d: got (%0d, %0d), expected (%0d, %0d)", INDEX, head.index,
               out_re, out_im, vectors[head.index].out_re, vectors[head.index].out_im);
      end
      checked++;
    end

    // inputs
    if (valid && i_rst_n) begin
      pending.push_back('{index: next_vector - 1, issued: cycle});
    end else if (valid) begin
      dropped++;
    end
    // start after the first reset so that no vector is lost to it
    started <= started | i_rst_n;
    if (loaded && started && next_vector < vectors.size() && (next_random() % 4) != 0) begin
      valid <= 1'b1;
      a_re <= A_WIDTH'(vectors[next_vector].a_re);
      a_im <= A_WIDTH'(vectors[next_vector].a_im);
      b_re <= B_WIDTH'(vectors[next_vector].b_re);
      b_im <= B_WIDTH'(vectors[next_vector].b_im);
      conj <= vectors[next_vector].conj;
      next_vector <= next_vector + 1;
    end else begin
      valid <= 1'b0;
      a_re  <= A_WIDTH'(next_random());
      conj  <= next_random() % 2 == 1;
    end

    if (loaded && next_vector == vectors.size() && !valid && pending.size() == 0 && !o_done) begin
      if (checked + dropped != vectors.size() || checked < vectors.size() / 2) begin
        $fatal(1, "cmul %0d: %0d checked, %0d dropped", INDEX, checked, dropped);
      end
      $display("cmul %0d: %0d results checked, %0d dropped by reset", INDEX, checked, dropped);
      o_done <= 1'b1;
    end
  end

endmodule
