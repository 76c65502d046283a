// Switch allocator proof harness

`include "mar_defs.vh"

module mar_rt_swa_formal (
    input wire clk,

    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] sa_request,
    input wire [         `MAR_PORTS*`MAR_NUM_VC*3-1:0] sa_rank,
    input wire [`MAR_PORTS*`MAR_NUM_VC*`MAR_PORTS-1:0] sa_port,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] sa_lane,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] vc_active,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] vca_grant,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] front_head,
    input wire [           `MAR_PORTS*`MAR_NUM_VC-1:0] front_tail
);

  localparam VCS = `MAR_PORTS * `MAR_NUM_VC;

  function automatic at_most_one(input [31:0] bits);
    at_most_one = (bits & (bits - 1)) == 32'd0;
  endfunction

  // Reset in the first cycle only
  reg  started_reg = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  assign rst_n = started_reg;

  wire [VCS-1:0] sa_grant;
  wire [VCS-1:0] sent_vc;
  wire [VCS-1:0] release_vc;
  wire [`MAR_PORTS*`MAR_H_USED_W-1:0] out_head;
  wire [`MAR_PORTS-1:0] m_flit_valid;
  wire [`MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc;
  wire [`MAR_PORTS-1:0] m_flit_head;
  wire [`MAR_PORTS-1:0] m_flit_tail;
  wire [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data;

  mar_rt_swa #(
      .RANK_W(3)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sa_request(sa_request),
      .sa_rank(sa_rank),
      .sa_port(sa_port),
      .sa_lane(sa_lane),
      .vc_active(vc_active),
      .vca_grant(vca_grant),
      .front_head(front_head),
      .front_tail(front_tail),
      .sa_grant(sa_grant),
      .sent_vc(sent_vc),
      .release_vc(release_vc),
      .read_data({(`MAR_PORTS * `MAR_FLIT_W) {1'b0}}),
      .next_set({(`MAR_PORTS * `MAR_SET_W) {1'b0}}),
      .out_head(out_head),
      .m_flit_valid(m_flit_valid),
      .m_flit_vc(m_flit_vc),
      .m_flit_head(m_flit_head),
      .m_flit_tail(m_flit_tail),
      .m_flit_data(m_flit_data)
  );

  genvar i;
  genvar p;
  genvar o;
  generate

    // Request exactly one output per VC
    for (i = 0; i < VCS; i = i + 1) begin : g_vc
      wire [`MAR_PORTS-1:0] port;

      assign port = sa_port[i*`MAR_PORTS+:`MAR_PORTS];

      always @(*) begin
        if (sa_request[i]) begin
          assume (port != {`MAR_PORTS{1'b0}});
          assume (at_most_one(port));
        end
      end

      // Check a grant answers a request that holds or wins a VC
      always @(posedge clk) begin
        if (rst_n) begin
          assert (!sa_grant[i] || sa_request[i]);
          assert (!sa_grant[i] || vc_active[i] || vca_grant[i]);
        end
      end
    end

    // Check one input per output and one output per input
    for (p = 0; p < `MAR_PORTS; p = p + 1) begin : g_port
      wire [`MAR_PORTS-1:0] won_at;

      for (o = 0; o < `MAR_PORTS; o = o + 1) begin : g_column
        assign won_at[o] = dut.out_select[o*`MAR_PORTS+p] && dut.used[p];
      end

      always @(posedge clk) begin
        if (rst_n) begin
          assert (at_most_one(dut.out_select[p*`MAR_PORTS+:`MAR_PORTS]));
          assert (at_most_one(won_at));
          assert (at_most_one(sa_grant[p*`MAR_NUM_VC+:`MAR_NUM_VC]));
          assert (at_most_one(sent_vc[p*`MAR_NUM_VC+:`MAR_NUM_VC]));
        end
      end
    end
  endgenerate

endmodule
