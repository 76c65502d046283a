// Router switch allocator and crossbar

`include "mar_defs.vh"

module mar_rt_swa #(
    parameter RANK_W = 3
) (
    input wire clk,
    input wire rst_n,

    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] sa_request,
    input  wire [    `MAR_PORTS*`MAR_NUM_VC*RANK_W-1:0] sa_rank,
    input  wire [`MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] sa_port,
    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] sa_lane,
    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] vc_active,
    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] vca_grant,
    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] front_head,
    input  wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] front_tail,
    output wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] sa_grant,
    output wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] sent_vc,
    output wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] release_vc,

    input  wire [`MAR_PORTS*`MAR_FLIT_W-1:0] read_data,
    input  wire [ `MAR_PORTS*`MAR_SET_W-1:0] next_set,
    output wire [`MAR_PORTS*`MAR_STRB_W-1:0] out_fields,

    output wire                   m_flit_valid,
    output wire [  `MAR_VC_W-1:0] m_flit_vc,
    output wire                   m_flit_head,
    output wire                   m_flit_tail,
    output wire [`MAR_FLIT_W-1:0] m_flit_data,

    output wire [            `MAR_DIRS-1:0] link_flit_valid,
    output wire [  `MAR_DIRS*`MAR_VC_W-1:0] link_flit_vc,
    output wire [            `MAR_DIRS-1:0] link_flit_head,
    output wire [            `MAR_DIRS-1:0] link_flit_tail,
    output wire [`MAR_DIRS*`MAR_FLIT_W-1:0] link_flit_data
);

  wire [`MAR_PORTS*`MAR_NUM_VC-1:0] in_grant;
  wire [`MAR_PORTS-1:0] in_valid;
  wire [`MAR_PORTS-1:0] in_usable;
  // The bit of an input's own port is never read, because U-turns are not connected.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_PORTS*`MAR_PORTS-1:0] in_port;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MAR_PORTS*RANK_W-1:0] in_rank;
  wire [`MAR_PORTS*`MAR_VC_W-1:0] in_vc;
  wire [`MAR_PORTS-1:0] in_head;
  wire [`MAR_PORTS-1:0] in_tail;
  wire [`MAR_PORTS*`MAR_PORTS-1:0] out_select;
  wire [`MAR_PORTS-1:0] out_won;
  wire [`MAR_PORTS-1:0] used;
  wire [`MAR_PORTS-1:0] out_fire;
  wire [`MAR_PORTS*`MAR_VC_W-1:0] out_vc;
  wire [`MAR_PORTS-1:0] out_head_bit;
  wire [`MAR_PORTS-1:0] out_tail;

  reg [`MAR_PORTS-1:0] xbar_valid_reg;
  reg [`MAR_PORTS*`MAR_PORTS-1:0] xbar_select_reg;
  reg [`MAR_PORTS*`MAR_VC_W-1:0] xbar_vc_reg;
  reg [`MAR_PORTS-1:0] xbar_head_reg;
  reg [`MAR_PORTS-1:0] xbar_tail_reg;
  reg flit_valid_reg;
  reg [`MAR_VC_W-1:0] flit_vc_reg;
  reg flit_head_reg;
  reg flit_tail_reg;
  reg [`MAR_FLIT_W-1:0] flit_data_reg;

  genvar p;
  genvar o;
  genvar v;
  generate

    // Pick one VC per input
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_input
      reg [`MAR_PORTS-1:0] port;
      reg [RANK_W-1:0] rank;
      reg [`MAR_VC_W-1:0] vc;
      reg head;
      reg tail;
      reg usable;
      integer n;

      mar_rt_arb #(
          .N(`MAR_NUM_VC),
          .RANK_W(RANK_W)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .request(sa_request[p*`MAR_NUM_VC+:`MAR_NUM_VC]),
          .rank(sa_rank[p*`MAR_NUM_VC*RANK_W+:`MAR_NUM_VC*RANK_W]),
          .advance(used[p]),
          .grant(in_grant[p*`MAR_NUM_VC+:`MAR_NUM_VC])
      );

      always @(*) begin
        port   = {`MAR_PORTS{1'b0}};
        rank   = {RANK_W{1'b0}};
        vc     = {`MAR_VC_W{1'b0}};
        head   = 1'b0;
        tail   = 1'b0;
        usable = 1'b0;
        for (n = 0; n < `MAR_NUM_VC; n = n + 1) begin
          if (in_grant[p*`MAR_NUM_VC+n]) begin
            port = port | sa_port[(p*`MAR_NUM_VC+n)*`MAR_PORTS+:`MAR_PORTS];
            rank = rank | sa_rank[(p*`MAR_NUM_VC+n)*RANK_W+:RANK_W];
            vc = vc | {n[`MAR_VC_CLASS], sa_lane[p*`MAR_NUM_VC+n]};
            head = head | front_head[p*`MAR_NUM_VC+n];
            tail = tail | front_tail[p*`MAR_NUM_VC+n];
            usable = usable | vc_active[p*`MAR_NUM_VC+n] | vca_grant[p*`MAR_NUM_VC+n];
          end
        end
      end

      assign in_valid[p] = |in_grant[p*`MAR_NUM_VC+:`MAR_NUM_VC];
      assign in_port[p*`MAR_PORTS+:`MAR_PORTS] = port;
      assign in_rank[p*RANK_W+:RANK_W] = rank;
      assign in_vc[p*`MAR_VC_W+:`MAR_VC_W] = vc;
      assign in_head[p] = head;
      assign in_tail[p] = tail;
      assign in_usable[p] = usable;
    end

    // Pick one input per output
    for (o = 0; o < `MAR_PORTS; o = o + 1) begin : g_output
      wire [`MAR_PORTS-1:0] request;
      reg [`MAR_VC_W-1:0] vc;
      reg head;
      reg tail;
      integer n;

      // Leave out the turn back to the input port, which only local traffic may take
      for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_request
        if ((p == o) && (o != `MAR_PORT_LOCAL)) begin : g_u_turn
          assign request[p] = 1'b0;
        end else begin : g_turn
          assign request[p] = in_valid[p] && in_port[p*`MAR_PORTS+o];
        end
      end

      mar_rt_arb #(
          .N(`MAR_PORTS),
          .RANK_W(RANK_W)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .request(request),
          .rank(in_rank),
          .advance(out_fire[o]),
          .grant(out_select[o*`MAR_PORTS+:`MAR_PORTS])
      );

      always @(*) begin
        vc   = {`MAR_VC_W{1'b0}};
        head = 1'b0;
        tail = 1'b0;
        for (n = 0; n < `MAR_PORTS; n = n + 1) begin
          if (out_select[o*`MAR_PORTS+n]) begin
            vc   = vc | in_vc[n*`MAR_VC_W+:`MAR_VC_W];
            head = head | in_head[n];
            tail = tail | in_tail[n];
          end
        end
      end

      assign out_fire[o] = |(out_select[o*`MAR_PORTS+:`MAR_PORTS] & used);
      assign out_vc[o*`MAR_VC_W+:`MAR_VC_W] = vc;
      assign out_head_bit[o] = head;
      assign out_tail[o] = tail;

      for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
        assign sent_vc[o*`MAR_NUM_VC+v] = out_fire[o] && (vc == v);
        assign release_vc[o*`MAR_NUM_VC+v] = out_fire[o] && tail && (vc == v);
      end
    end

    // Use a grant only when its VC is held or allocated now
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_used
      wire [`MAR_PORTS-1:0] won_at;

      for (o = 0; o < `MAR_PORTS; o = o + 1) begin : g_column
        assign won_at[o] = out_select[o*`MAR_PORTS+p];
      end
      assign out_won[p] = |won_at;
      assign used[p] = out_won[p] && in_usable[p];
      assign sa_grant[p*`MAR_NUM_VC+:`MAR_NUM_VC] = in_grant[p*`MAR_NUM_VC+:`MAR_NUM_VC] & {`MAR_NUM_VC{used[p]}};
    end
  endgenerate

  // Register crossbar setting
  integer out_index;
  integer xbar_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      xbar_valid_reg <= {`MAR_PORTS{1'b0}};
      xbar_select_reg <= {(`MAR_PORTS * `MAR_PORTS) {1'b0}};
      xbar_vc_reg <= {(`MAR_PORTS * `MAR_VC_W) {1'b0}};
      xbar_head_reg <= {`MAR_PORTS{1'b0}};
      xbar_tail_reg <= {`MAR_PORTS{1'b0}};
    end else begin
      xbar_valid_reg <= out_fire;
      for (out_index = 0; out_index < `MAR_PORTS; out_index = out_index + 1) begin
        xbar_select_reg[out_index*`MAR_PORTS+:`MAR_PORTS] <= out_select[out_index*`MAR_PORTS+:`MAR_PORTS] & used;
      end
      xbar_vc_reg   <= out_vc;
      xbar_head_reg <= out_head_bit;
      xbar_tail_reg <= out_tail;
    end
  end

  // Cross the switch
  reg [`MAR_FLIT_W-1:0] xbar_data[0:`MAR_PORTS-1];
  integer in_index;

  always @(*) begin
    for (xbar_index = 0; xbar_index < `MAR_PORTS; xbar_index = xbar_index + 1) begin
      xbar_data[xbar_index] = {`MAR_FLIT_W{1'b0}};
      for (in_index = 0; in_index < `MAR_PORTS; in_index = in_index + 1) begin
        if (xbar_select_reg[xbar_index*`MAR_PORTS+in_index] && ((in_index != xbar_index) || (xbar_index == `MAR_PORT_LOCAL))) begin
          xbar_data[xbar_index] = xbar_data[xbar_index] | read_data[in_index*`MAR_FLIT_W+:`MAR_FLIT_W];
        end
      end
    end
  end

  generate
    for (o = 0; o < `MAR_PORTS; o = o + 1) begin : g_head
      assign out_fields[o*`MAR_STRB_W+:`MAR_STRB_W] = xbar_data[o][`MAR_F_STRB];
    end
  endgenerate

  // Rewrite SET in heads only, because the strobe field of a later flit holds other fields
  reg [`MAR_FLIT_W-1:0] leaving_data[0:`MAR_PORTS-1];
  integer leave_index;

  always @(*) begin
    for (leave_index = 0; leave_index < `MAR_PORTS; leave_index = leave_index + 1) begin
      leaving_data[leave_index] = xbar_data[leave_index];
      if (xbar_head_reg[leave_index]) begin
        leaving_data[leave_index][`MAR_RT_SET] = next_set[leave_index*`MAR_SET_W+:`MAR_SET_W];
      end
    end
  end

  // Register the local output only
  always @(posedge clk) begin
    if (!rst_n) begin
      flit_valid_reg <= 1'b0;
      flit_vc_reg <= {`MAR_VC_W{1'b0}};
      flit_head_reg <= 1'b0;
      flit_tail_reg <= 1'b0;
    end else begin
      flit_valid_reg <= xbar_valid_reg[`MAR_PORT_LOCAL];
      flit_vc_reg <= xbar_vc_reg[`MAR_PORT_LOCAL*`MAR_VC_W+:`MAR_VC_W];
      flit_head_reg <= xbar_head_reg[`MAR_PORT_LOCAL];
      flit_tail_reg <= xbar_tail_reg[`MAR_PORT_LOCAL];
    end
  end

  always @(posedge clk) begin
    flit_data_reg <= leaving_data[`MAR_PORT_LOCAL];
  end

  assign m_flit_valid = flit_valid_reg;
  assign m_flit_vc = flit_vc_reg;
  assign m_flit_head = flit_head_reg;
  assign m_flit_tail = flit_tail_reg;
  assign m_flit_data = flit_data_reg;

  // Hand each mesh sender the flit of its next link cycle, which it encodes and registers
  generate
    for (o = 1; o < `MAR_PORTS; o = o + 1) begin : g_link
      assign link_flit_valid[o-1] = xbar_valid_reg[o];
      assign link_flit_vc[(o-1)*`MAR_VC_W+:`MAR_VC_W] = xbar_vc_reg[o*`MAR_VC_W+:`MAR_VC_W];
      assign link_flit_head[o-1] = xbar_head_reg[o];
      assign link_flit_tail[o-1] = xbar_tail_reg[o];
      assign link_flit_data[(o-1)*`MAR_FLIT_W+:`MAR_FLIT_W] = leaving_data[o];
    end
  endgenerate

endmodule
