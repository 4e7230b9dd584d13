// Collector checker

module bol_collector_chk #(
    parameter integer MAX_GENS = 1024,
    parameter integer NUM_ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [10:0] num_gens,
    input logic epoch_start,
    input logic abort,
    input logic [NUM_ENGINES-1:0] adj_rd_en,
    input logic [NUM_ENGINES*10-1:0] adj_rd_index,
    input logic [NUM_ENGINES-1:0] disp_valid,
    input logic [NUM_ENGINES*10-1:0] disp_gen,
    input logic busy,
    input logic done
);

  localparam int GenW = 10;

  function automatic logic [2:0] bank_of(logic [GenW-1:0] gen);
    return gen[2:0] ^ gen[5:3] ^ gen[8:6] ^ {2'b00, gen[9]};
  endfunction

  // Epoch starts only on an idle collector
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_start |-> !busy)
  else $error("epoch_start while the collector is busy");

  // Geometry holds during an epoch
  a_num_gens_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !epoch_start |-> $stable(num_gens))
  else $error("num_gens changed during an epoch");

  // Done is a single pulse on an idle collector
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy ##1 !done)
  else $error("done longer than one cycle or while busy");

  // Each read becomes a dispatch in the next cycle
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_port
    a_read_dispatch :
    assert property (@(posedge clk) disable iff (!rst_n)
        adj_rd_en[e] |=> disp_valid[e] && disp_gen[e*GenW+:GenW] == $past(
        adj_rd_index[e*GenW+:GenW]
    ))
    else $error("engine %0d read without a dispatch", e);

    a_dispatch_read :
    assert property (@(posedge clk) disable iff (!rst_n) disp_valid[e] |-> $past(adj_rd_en[e]))
    else $error("engine %0d dispatch without a read", e);
  end

  // Ports enabled together address distinct banks
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        for (int f = e + 1; f < NUM_ENGINES; f++) begin
          if (adj_rd_en[e] && adj_rd_en[f]) begin
            a_distinct_banks :
            assert (bank_of(adj_rd_index[e*GenW+:GenW]) != bank_of(adj_rd_index[f*GenW+:GenW]))
            else
              $error(
                  "ports %0d and %0d read generators %0d and %0d in bank %0d",
                  e,
                  f,
                  adj_rd_index[e*GenW+:GenW],
                  adj_rd_index[f*GenW+:GenW],
                  bank_of(
                      adj_rd_index[e*GenW+:GenW]
                  )
              );
          end
        end
      end
    end
  end

  // Count every generator of the epoch once
  logic epoch_active;
  logic [10:0] epoch_gens;
  logic [MAX_GENS-1:0] seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_active <= 1'b0;
      epoch_gens <= '0;
      seen <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (disp_valid[e]) begin
          a_dispatch_in_epoch :
          assert (epoch_active)
          else $error("engine %0d dispatch outside an epoch", e);
          a_dispatch_range :
          assert (int'(disp_gen[e*GenW+:GenW]) < int'(epoch_gens))
          else
            $error(
                "generator %0d dispatched past num_gens %0d", disp_gen[e*GenW+:GenW], epoch_gens
            );
          if (int'(disp_gen[e*GenW+:GenW]) < MAX_GENS) begin
            a_dispatch_once :
            assert (!seen[disp_gen[e*GenW+:GenW]])
            else $error("generator %0d dispatched twice in one epoch", disp_gen[e*GenW+:GenW]);
            seen[disp_gen[e*GenW+:GenW]] <= 1'b1;
          end
        end
      end

      if (done) begin
        for (int g = 0; g < MAX_GENS; g++) begin
          if (g < int'(epoch_gens)) begin
            a_dispatch_all :
            assert (seen[g])
            else $error("generator %0d never dispatched before done", g);
          end
        end
        a_done_in_epoch :
        assert (epoch_active)
        else $error("done outside an epoch");
        epoch_active <= 1'b0;
      end

      if (epoch_start) begin
        epoch_active <= 1'b1;
        epoch_gens <= num_gens;
        seen <= '0;
      end

      if (abort) begin
        epoch_active <= 1'b0;
      end
    end
  end

endmodule

bind bol_collector bol_collector_chk #(
    .MAX_GENS(MAX_GENS),
    .NUM_ENGINES(NUM_ENGINES)
) u_collector_chk (
    .clk(clk),
    .rst_n(rst_n),
    .num_gens(num_gens),
    .epoch_start(epoch_start),
    .abort(abort),
    .adj_rd_en(adj_rd_en),
    .adj_rd_index(adj_rd_index),
    .disp_valid(disp_valid),
    .disp_gen(disp_gen),
    .busy(busy),
    .done(done)
);
