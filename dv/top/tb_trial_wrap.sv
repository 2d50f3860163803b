// Testbench wrapper that gives the layout's trial block the ports of the whole cache, with its one slice on memory port 0.
module tb_trial_wrap
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // CLIENT PORTS
  input  logic       [NumPorts-1:0]           cl_aw_valid_i,
  output logic       [NumPorts-1:0]           cl_aw_ready_o,
  input  axi_ax_t    [NumPorts-1:0]           cl_aw_i,
  input  logic       [NumPorts-1:0]           cl_w_valid_i,
  output logic       [NumPorts-1:0]           cl_w_ready_o,
  input  axi_w_t     [NumPorts-1:0]           cl_w_i,
  output logic       [NumPorts-1:0]           cl_b_valid_o,
  input  logic       [NumPorts-1:0]           cl_b_ready_i,
  output axi_b_t     [NumPorts-1:0]           cl_b_o,
  input  logic       [NumPorts-1:0]           cl_ar_valid_i,
  output logic       [NumPorts-1:0]           cl_ar_ready_o,
  input  axi_ax_t    [NumPorts-1:0]           cl_ar_i,
  output logic       [NumPorts-1:0]           cl_r_valid_o,
  input  logic       [NumPorts-1:0]           cl_r_ready_i,
  output axi_r_t     [NumPorts-1:0]           cl_r_o,

  // HOST PORT
  input  logic                                host_link_ready_i,
  output logic                                host_link_ready_o,
  input  logic                                hreq_valid_i,
  input  hreq_msg_t                           hreq_i,
  output logic                                hreq_credit_o,
  input  logic                                hwb_valid_i,
  input  hwb_msg_t                            hwb_i,
  output logic                                hwb_credit_o,
  input  logic                                hrsp_valid_i,
  input  hrsp_msg_t                           hrsp_i,
  output logic                                hrsp_credit_o,
  input  logic                                hdat_valid_i,
  input  hdat_msg_t                           hdat_i,
  output logic                                hdat_credit_o,
  output logic                                dbi_valid_o,
  output dbi_msg_t                            dbi_o,
  input  logic                                dbi_credit_i,
  output logic                                drsp_valid_o,
  output drsp_msg_t                           drsp_o,
  input  logic                                drsp_credit_i,
  output logic                                ddat_valid_o,
  output ddat_msg_t                           ddat_o,
  input  logic                                ddat_credit_i,

  // MEMORY PORTS
  output logic       [NumSlices-1:0]          mem_aw_valid_o,
  input  logic       [NumSlices-1:0]          mem_aw_ready_i,
  output mem_ax_t    [NumSlices-1:0]          mem_aw_o,
  output logic       [NumSlices-1:0]          mem_w_valid_o,
  input  logic       [NumSlices-1:0]          mem_w_ready_i,
  output mem_w_t     [NumSlices-1:0]          mem_w_o,
  input  logic       [NumSlices-1:0]          mem_b_valid_i,
  output logic       [NumSlices-1:0]          mem_b_ready_o,
  input  mem_b_t     [NumSlices-1:0]          mem_b_i,
  output logic       [NumSlices-1:0]          mem_ar_valid_o,
  input  logic       [NumSlices-1:0]          mem_ar_ready_i,
  output mem_ax_t    [NumSlices-1:0]          mem_ar_o,
  input  logic       [NumSlices-1:0]          mem_r_valid_i,
  output logic       [NumSlices-1:0]          mem_r_ready_o,
  input  mem_r_t     [NumSlices-1:0]          mem_r_i,

  // APB
  input  logic                                apb_psel_i,
  input  logic                                apb_penable_i,
  input  logic                                apb_pwrite_i,
  input  logic       [15:0]                   apb_paddr_i,
  input  logic       [31:0]                   apb_pwdata_i,
  input  logic       [3:0]                    apb_pstrb_i,
  input  logic       [2:0]                    apb_pprot_i,
  output logic                                apb_pready_o,
  output logic       [31:0]                   apb_prdata_o,
  output logic                                apb_pslverr_o,

  output logic                                irq_o
);

  localparam int unsigned PlacedSlice = 0;

  // TRIAL BLOCK
  // The block takes no parameters, because its netlist is synthesized at the reduced size.
  ia_llc_pnr_top u_trial (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cl_aw_valid_i    (cl_aw_valid_i),
    .cl_aw_ready_o    (cl_aw_ready_o),
    .cl_aw_i          (cl_aw_i),
    .cl_w_valid_i     (cl_w_valid_i),
    .cl_w_ready_o     (cl_w_ready_o),
    .cl_w_i           (cl_w_i),
    .cl_b_valid_o     (cl_b_valid_o),
    .cl_b_ready_i     (cl_b_ready_i),
    .cl_b_o           (cl_b_o),
    .cl_ar_valid_i    (cl_ar_valid_i),
    .cl_ar_ready_o    (cl_ar_ready_o),
    .cl_ar_i          (cl_ar_i),
    .cl_r_valid_o     (cl_r_valid_o),
    .cl_r_ready_i     (cl_r_ready_i),
    .cl_r_o           (cl_r_o),
    .host_link_ready_i(host_link_ready_i),
    .host_link_ready_o(host_link_ready_o),
    .hreq_valid_i     (hreq_valid_i),
    .hreq_i           (hreq_i),
    .hreq_credit_o    (hreq_credit_o),
    .hwb_valid_i      (hwb_valid_i),
    .hwb_i            (hwb_i),
    .hwb_credit_o     (hwb_credit_o),
    .hrsp_valid_i     (hrsp_valid_i),
    .hrsp_i           (hrsp_i),
    .hrsp_credit_o    (hrsp_credit_o),
    .hdat_valid_i     (hdat_valid_i),
    .hdat_i           (hdat_i),
    .hdat_credit_o    (hdat_credit_o),
    .dbi_valid_o      (dbi_valid_o),
    .dbi_o            (dbi_o),
    .dbi_credit_i     (dbi_credit_i),
    .drsp_valid_o     (drsp_valid_o),
    .drsp_o           (drsp_o),
    .drsp_credit_i    (drsp_credit_i),
    .ddat_valid_o     (ddat_valid_o),
    .ddat_o           (ddat_o),
    .ddat_credit_i    (ddat_credit_i),
    .mem_aw_valid_o   (mem_aw_valid_o[PlacedSlice]),
    .mem_aw_ready_i   (mem_aw_ready_i[PlacedSlice]),
    .mem_aw_o         (mem_aw_o[PlacedSlice]),
    .mem_w_valid_o    (mem_w_valid_o[PlacedSlice]),
    .mem_w_ready_i    (mem_w_ready_i[PlacedSlice]),
    .mem_w_o          (mem_w_o[PlacedSlice]),
    .mem_b_valid_i    (mem_b_valid_i[PlacedSlice]),
    .mem_b_ready_o    (mem_b_ready_o[PlacedSlice]),
    .mem_b_i          (mem_b_i[PlacedSlice]),
    .mem_ar_valid_o   (mem_ar_valid_o[PlacedSlice]),
    .mem_ar_ready_i   (mem_ar_ready_i[PlacedSlice]),
    .mem_ar_o         (mem_ar_o[PlacedSlice]),
    .mem_r_valid_i    (mem_r_valid_i[PlacedSlice]),
    .mem_r_ready_o    (mem_r_ready_o[PlacedSlice]),
    .mem_r_i          (mem_r_i[PlacedSlice]),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (apb_pstrb_i),
    .apb_pprot_i      (apb_pprot_i),
    .apb_pready_o     (apb_pready_o),
    .apb_prdata_o     (apb_prdata_o),
    .apb_pslverr_o    (apb_pslverr_o),
    .irq_o            (irq_o)
  );

  // ABSENT SLICES
  // Their memory ports send nothing and take no response, and their ready inputs are ignored.
  for (genvar s = 0; s < NumSlices; s++) begin : gen_idle_memory
    if (s != PlacedSlice) begin : gen_idle
      assign mem_aw_valid_o[s] = 1'b0;
      assign mem_aw_o[s]       = '0;
      assign mem_w_valid_o[s]  = 1'b0;
      assign mem_w_o[s]        = '0;
      assign mem_b_ready_o[s]  = 1'b0;
      assign mem_ar_valid_o[s] = 1'b0;
      assign mem_ar_o[s]       = '0;
      assign mem_r_ready_o[s]  = 1'b0;
    end
  end

endmodule
