// Proof and simulation harness for the gather and scatter networks of mct_perm_net
module mct_fv_perm_net #(
    parameter int unsigned Banks = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] stim
);

  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Width = (Banks > 4) ? 2 : 4;
  localparam int unsigned RowBits = 8;

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [Width-1:0] value_t;

  // Lane count P from 1 to S, row and a sub-block for every engine
  logic   [BankBits:0] lanes;
  logic   [ RowBits-1:0] row;
  bank_t  [   Banks-1:0] engine_sub;
  logic   [   Banks-1:0] active;
  bank_t  [   Banks-1:0] engine_bank;
  value_t [   Banks-1:0] sub_value;
  value_t [   Banks-1:0] engine_value;

  assign lanes = (BankBits + 1)'(stim[0+:BankBits]) + 1'b1;
  assign row   = stim[4+:RowBits];

  // Swapping every entry with any other reaches every permutation, so every
  // assignment of sub-blocks to engines is legal stimulus and none is masked away.
  always_comb begin
    bank_t swap;
    for (int engine = 0; engine < Banks; engine++) begin
      engine_sub[engine] = bank_t'(engine);
    end
    for (int engine = 0; engine < Banks; engine++) begin
      swap = stim[20+BankBits*engine+:BankBits];
      {engine_sub[engine], engine_sub[swap]} = {engine_sub[swap], engine_sub[engine]};
    end
  end

  // The swaps always leave distinct sub-blocks. We test that again and gate
  // every engine with it, because the solver cannot see it through the swaps.
  logic distinct;

  always_comb begin
    distinct = 1'b1;
    for (int first = 0; first < Banks; first++) begin
      for (int second = first + 1; second < Banks; second++) begin
        distinct = distinct && engine_sub[first] != engine_sub[second];
      end
    end
  end

  // An engine idles when its sub-block is beyond P or it is fenced
  for (genvar engine = 0; engine < Banks; engine++) begin : g_engine
    assign active[engine] = distinct && ((BankBits + 1)'(engine_sub[engine]) < lanes) &&
        !stim[12+engine];
    assign engine_bank[engine] = bank_t'(row) + engine_sub[engine];
    assign engine_value[engine] = ~stim[44+Width*engine+:Width];
  end

  for (genvar sub = 0; sub < Banks; sub++) begin : g_sub
    assign sub_value[sub] = stim[44+Width*sub+:Width] ^ value_t'(sub);
  end

  // Read side: bank k holds the value of sub-block (k - r) mod S at this row. S is a
  // power of two, so the sums are taken modulo S by truncating them to the bank width.
  value_t [Banks-1:0] bank_value;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    bank_t bank_sub;

    assign bank_sub = bank_t'(bank) - bank_t'(row);
    assign bank_value[bank] = sub_value[bank_sub];
  end

  logic   [Banks-1:0] gather_valid;
  value_t [Banks-1:0] gather_data;
  logic   [Banks-1:0] scatter_valid;
  value_t [Banks-1:0] scatter_data;

  mct_perm_net #(
      .N      (Banks),
      .Width  (Width),
      .Scatter(1'b0)
  ) u_gather (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ('0),
      .in_data  (bank_value),
      .sel      (engine_bank),
      .sel_valid(active),
      .out_valid(gather_valid),
      .out_data (gather_data)
  );

  mct_perm_net #(
      .N      (Banks),
      .Width  (Width),
      .Scatter(1'b1)
  ) u_scatter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (active),
      .in_data  (engine_value),
      .sel      (engine_bank),
      .sel_valid('0),
      .out_valid(scatter_valid),
      .out_data (scatter_data)
  );

  // Expected outputs, from the layout alone
  logic   [Banks-1:0] bank_written;
  value_t [Banks-1:0] bank_expected;
  logic               bank_twice;
  value_t [Banks-1:0] engine_expected;

  always_comb begin
    bank_written  = '0;
    bank_expected = '0;
    bank_twice    = 1'b0;
    for (int engine = 0; engine < Banks; engine++) begin
      engine_expected[engine] = sub_value[engine_sub[engine]];
      if (active[engine]) begin
        bank_twice = bank_twice || bank_written[engine_bank[engine]];
        bank_written[engine_bank[engine]] = 1'b1;
        bank_expected[engine_bank[engine]] = engine_value[engine];
      end
    end
  end

  logic               started_q;
  logic   [Banks-1:0] active_q;
  value_t [Banks-1:0] engine_expected_q;
  logic   [Banks-1:0] bank_written_q;
  value_t [Banks-1:0] bank_expected_q;
  value_t [Banks-1:0] gather_data_q;
  value_t [Banks-1:0] scatter_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q      <= 1'b0;
      active_q       <= '0;
      bank_written_q <= '0;
    end else begin
      started_q      <= 1'b1;
      active_q       <= active;
      bank_written_q <= bank_written;
    end
  end

  always_ff @(posedge clk) begin
    engine_expected_q <= engine_expected;
    bank_expected_q   <= bank_expected;
    gather_data_q     <= gather_data;
    scatter_data_q    <= scatter_data;
  end

  logic [Banks-1:0] gather_ok;
  logic [Banks-1:0] scatter_ok;
  logic [Banks-1:0] gather_hold_ok;
  logic [Banks-1:0] scatter_hold_ok;

  for (genvar port = 0; port < Banks; port++) begin : g_check
    assign gather_ok[port] = (gather_valid[port] == active_q[port]) &&
        (!active_q[port] || gather_data[port] == engine_expected_q[port]);
    assign scatter_ok[port] = (scatter_valid[port] == bank_written_q[port]) &&
        (!bank_written_q[port] || scatter_data[port] == bank_expected_q[port]);
    assign gather_hold_ok[port] = gather_valid[port] || gather_data[port] == gather_data_q[port];
    assign scatter_hold_ok[port] = scatter_valid[port] ||
        scatter_data[port] == scatter_data_q[port];
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (init_q == !rst_n);

  a_one_bank :
  assert property (@(posedge clk) !rst_n || !bank_twice);
  a_gather :
  assert property (@(posedge clk) !rst_n || gather_ok == '1);
  a_scatter :
  assert property (@(posedge clk) !rst_n || scatter_ok == '1);
  a_hold :
  assert property (@(posedge clk) !started_q || (gather_hold_ok == '1 && scatter_hold_ok == '1));
`else
  a_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_twice);

  for (genvar port = 0; port < Banks; port++) begin : g_assert
    a_gather :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[port] |=> gather_valid[port] && gather_data[port] == $past(
        engine_expected[port]
    ));
    a_gather_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !active[port] |=> !gather_valid[port]);
    a_scatter :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_written[port] |=> scatter_valid[port] && scatter_data[port] == $past(
        bank_expected[port]
    ));
    a_scatter_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bank_written[port] |=> !scatter_valid[port]);
    a_hold :
    assert property (@(posedge clk) disable iff (!started_q)
        !gather_valid[port] |-> $stable(gather_data[port]));
    a_scatter_hold :
    assert property (@(posedge clk) disable iff (!started_q)
        !scatter_valid[port] |-> $stable(scatter_data[port]));
  end
`endif

endmodule
