// Router ports as flits

`include "mar_defs.vh"

module mar_router_view (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic s_flit_valid,
    input logic [`MAR_VC_W-1:0] s_flit_vc,
    input logic s_flit_head,
    input logic s_flit_tail,
    input logic [`MAR_FLIT_W-1:0] s_flit_data,
    input logic s_credit_valid,
    input logic [`MAR_VC_W-1:0] s_credit_vc,
    input logic m_flit_valid,
    input logic [`MAR_VC_W-1:0] m_flit_vc,
    input logic m_flit_head,
    input logic m_flit_tail,
    input logic [`MAR_FLIT_W-1:0] m_flit_data,
    input logic m_credit_valid,
    input logic [`MAR_VC_W-1:0] m_credit_vc,
    input logic [`MAR_DIRS*`MAR_FWD_W-1:0] s_link_word,
    input logic [`MAR_DIRS*`MAR_REV_W-1:0] s_link_reverse,
    input logic [`MAR_DIRS*`MAR_FWD_W-1:0] m_link_word,
    input logic [`MAR_DIRS*`MAR_REV_W-1:0] m_link_reverse
);

  logic [`MAR_PORTS-1:0] in_flit_valid;
  logic [`MAR_PORTS*`MAR_VC_W-1:0] in_flit_vc;
  logic [`MAR_PORTS-1:0] in_flit_head;
  logic [`MAR_PORTS-1:0] in_flit_tail;
  logic [`MAR_PORTS*`MAR_FLIT_W-1:0] in_flit_data;
  logic [`MAR_PORTS-1:0] in_credit_valid;
  logic [`MAR_PORTS*`MAR_VC_W-1:0] in_credit_vc;
  logic [`MAR_PORTS-1:0] out_flit_valid;
  logic [`MAR_PORTS*`MAR_VC_W-1:0] out_flit_vc;
  logic [`MAR_PORTS-1:0] out_flit_head;
  logic [`MAR_PORTS-1:0] out_flit_tail;
  logic [`MAR_PORTS*`MAR_FLIT_W-1:0] out_flit_data;
  logic [`MAR_PORTS*`MAR_NUM_VC*`MAR_CREDIT_W-1:0] out_credit_return;
  logic [`MAR_DIRS*`MAR_CONG_W-1:0] report;
  logic [`MAR_DIRS*`MAR_CONG_W-1:0] remote_measure;

  // Take the local port as it is
  assign in_flit_valid[`MAR_PORT_LOCAL] = s_flit_valid;
  assign in_flit_vc[`MAR_VC_W-1:0] = s_flit_vc;
  assign in_flit_head[`MAR_PORT_LOCAL] = s_flit_head;
  assign in_flit_tail[`MAR_PORT_LOCAL] = s_flit_tail;
  assign in_flit_data[`MAR_FLIT_W-1:0] = s_flit_data;
  assign in_credit_valid[`MAR_PORT_LOCAL] = s_credit_valid;
  assign in_credit_vc[`MAR_VC_W-1:0] = s_credit_vc;
  assign out_flit_valid[`MAR_PORT_LOCAL] = m_flit_valid;
  assign out_flit_vc[`MAR_VC_W-1:0] = m_flit_vc;
  assign out_flit_head[`MAR_PORT_LOCAL] = m_flit_head;
  assign out_flit_tail[`MAR_PORT_LOCAL] = m_flit_tail;
  assign out_flit_data[`MAR_FLIT_W-1:0] = m_flit_data;
  for (genvar v = 0; v < `MAR_NUM_VC; v++) begin : g_local_credit
    assign out_credit_return[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] = `MAR_CREDIT_W'(m_credit_valid && m_credit_vc == v);
  end

  // Read each mesh port through the words on its wires
  for (genvar p = 1; p < `MAR_PORTS; p++) begin : g_mesh
    localparam int DIR = p - 1;

    logic [`MAR_FWD_W-1:0] in_word;
    logic [`MAR_FWD_W-1:0] out_word;
    logic [`MAR_REV_W-1:0] in_reverse;
    logic [`MAR_REV_W-1:0] out_reverse;
    logic in_good;
    logic out_good;
    logic in_reverse_good;
    logic out_reverse_good;
    logic [`MAR_LINK_SEQ_W-1:0] in_expected;
    logic [`MAR_LINK_SEQ_W-1:0] out_expected;
    logic [`MAR_REV_CREDIT] in_count_last;
    logic [`MAR_REV_CREDIT] out_count_last;
    logic [`MAR_CONG_W-1:0] congestion_last;
    logic in_accept;
    logic out_accept;

    mar_link_word_view u_in_word (
        .word(s_link_word[DIR*`MAR_FWD_W+:`MAR_FWD_W]),
        .fixed(in_word),
        .good(in_good)
    );

    mar_link_word_view u_out_word (
        .word(m_link_word[DIR*`MAR_FWD_W+:`MAR_FWD_W]),
        .fixed(out_word),
        .good(out_good)
    );

    mar_link_reverse_view u_in_reverse (
        .word(s_link_reverse[DIR*`MAR_REV_W+:`MAR_REV_W]),
        .fixed(in_reverse),
        .good(in_reverse_good)
    );

    mar_link_reverse_view u_out_reverse (
        .word(m_link_reverse[DIR*`MAR_REV_W+:`MAR_REV_W]),
        .fixed(out_reverse),
        .good(out_reverse_good)
    );

    // Count a flit once, when a receiver would accept it
    assign in_accept = in_good && in_word[`MAR_FWD_VALID] && (in_word[`MAR_FWD_SEQ] == in_expected);
    assign out_accept = out_good && out_word[`MAR_FWD_VALID] && (out_word[`MAR_FWD_SEQ] == out_expected);

    assign in_flit_valid[p] = in_accept;
    assign in_flit_vc[p*`MAR_VC_W+:`MAR_VC_W] = in_word[`MAR_FWD_VC];
    assign in_flit_head[p] = in_word[`MAR_FWD_HEAD];
    assign in_flit_tail[p] = in_word[`MAR_FWD_TAIL];
    assign in_flit_data[p*`MAR_FLIT_W+:`MAR_FLIT_W] = in_word[`MAR_FWD_PAYLOAD];
    assign out_flit_valid[p] = out_accept;
    assign out_flit_vc[p*`MAR_VC_W+:`MAR_VC_W] = out_word[`MAR_FWD_VC];
    assign out_flit_head[p] = out_word[`MAR_FWD_HEAD];
    assign out_flit_tail[p] = out_word[`MAR_FWD_TAIL];
    assign out_flit_data[p*`MAR_FLIT_W+:`MAR_FLIT_W] = out_word[`MAR_FWD_PAYLOAD];

    // Turn the cumulative counts into credits, and keep the last good report
    always_comb begin
      in_credit_valid[p] = 1'b0;
      in_credit_vc[p*`MAR_VC_W+:`MAR_VC_W] = '0;
      for (int v = 0; v < `MAR_NUM_VC; v++) begin
        if (in_reverse_good && in_reverse[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] != in_count_last[v*`MAR_CREDIT_W+:`MAR_CREDIT_W]) begin
          in_credit_valid[p] = 1'b1;
          in_credit_vc[p*`MAR_VC_W+:`MAR_VC_W] = `MAR_VC_W'(v);
        end
        out_credit_return[(p*`MAR_NUM_VC+v)*`MAR_CREDIT_W+:`MAR_CREDIT_W] = out_reverse_good ?
            out_reverse[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] - out_count_last[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] : '0;
      end
    end

    assign report[DIR*`MAR_CONG_W+:`MAR_CONG_W] = in_reverse[`MAR_REV_CONG];
    assign remote_measure[DIR*`MAR_CONG_W+:`MAR_CONG_W] = out_reverse_good ? out_reverse[`MAR_REV_CONG] : congestion_last;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_expected <= '0;
        out_expected <= '0;
        in_count_last <= '0;
        out_count_last <= '0;
        congestion_last <= `MAR_MEASURE_FULL;
      end else begin
        if (in_accept) in_expected <= in_expected + 1'b1;
        if (out_accept) out_expected <= out_expected + 1'b1;
        if (in_reverse_good) in_count_last <= in_reverse[`MAR_REV_CREDIT];
        if (out_reverse_good) begin
          out_count_last <= out_reverse[`MAR_REV_CREDIT];
          congestion_last <= out_reverse[`MAR_REV_CONG];
        end
      end
    end

    // The router encodes its own reverse word from registers, so it must always decode clean
    a_own_reverse_good :
    assert property (@(posedge clk) disable iff (!rst_n) in_reverse_good && $countones(in_credit_valid[p]) <= 1);
  end

  mar_route_checker u_route_checker (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
      .s_flit_valid(in_flit_valid),
      .s_flit_vc(in_flit_vc),
      .s_flit_head(in_flit_head),
      .s_flit_tail(in_flit_tail),
      .s_flit_data(in_flit_data),
      .m_flit_valid(out_flit_valid),
      .m_flit_vc(out_flit_vc),
      .m_flit_head(out_flit_head),
      .m_flit_tail(out_flit_tail),
      .m_flit_data(out_flit_data)
  );

  mar_link_checker u_link_checker (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
      .s_flit_valid(in_flit_valid),
      .s_flit_vc(in_flit_vc),
      .s_flit_head(in_flit_head),
      .s_flit_tail(in_flit_tail),
      .s_flit_data(in_flit_data),
      .s_credit_valid(in_credit_valid),
      .s_credit_vc(in_credit_vc),
      .s_congestion(report),
      .m_flit_valid(out_flit_valid),
      .m_flit_vc(out_flit_vc),
      .m_flit_head(out_flit_head),
      .m_flit_tail(out_flit_tail),
      .m_flit_data(out_flit_data),
      .m_credit_return(out_credit_return),
      .m_congestion(remote_measure)
  );

  mar_cover_monitor u_cover_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
      .s_flit_valid(in_flit_valid),
      .s_flit_vc(in_flit_vc),
      .s_flit_head(in_flit_head),
      .s_flit_data(in_flit_data),
      .s_credit_valid(in_credit_valid),
      .s_credit_vc(in_credit_vc),
      .m_flit_valid(out_flit_valid),
      .m_flit_vc(out_flit_vc),
      .m_flit_head(out_flit_head),
      .m_flit_data(out_flit_data)
  );

  mar_perf_probe u_perf_probe (
      .clk(clk),
      .rst_n(rst_n),
      .node_x(node_x),
      .node_y(node_y),
      .s_flit_valid(in_flit_valid),
      .s_flit_vc(in_flit_vc),
      .s_flit_head(in_flit_head),
      .s_flit_tail(in_flit_tail),
      .s_flit_data(in_flit_data),
      .m_flit_valid(out_flit_valid),
      .m_flit_vc(out_flit_vc),
      .m_flit_head(out_flit_head),
      .m_flit_tail(out_flit_tail),
      .m_flit_data(out_flit_data),
      .m_credit_valid(m_credit_valid),
      .m_credit_vc(m_credit_vc)
  );
endmodule
