// Top-level wrapper that splits the struct ports of the cache into plain field vectors for the C++ harness.
module tb_top
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
#(
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  parameter int unsigned PaWidth = FullPaWidth
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,

  // CLIENT AW
  input  logic [NumPorts-1:0]                         cl_aw_valid_i,
  output logic [NumPorts-1:0]                         cl_aw_ready_o,
  input  logic [NumPorts-1:0][AxiIdWidth-1:0]         cl_aw_id_i,
  input  logic [NumPorts-1:0][AxiAddrWidth-1:0]       cl_aw_addr_i,
  input  logic [NumPorts-1:0][7:0]                    cl_aw_len_i,
  input  logic [NumPorts-1:0][2:0]                    cl_aw_size_i,
  input  logic [NumPorts-1:0][1:0]                    cl_aw_burst_i,
  input  logic [NumPorts-1:0]                         cl_aw_lock_i,
  input  logic [NumPorts-1:0][AxiUserWidth-1:0]       cl_aw_user_i,

  // CLIENT W
  input  logic [NumPorts-1:0]                         cl_w_valid_i,
  output logic [NumPorts-1:0]                         cl_w_ready_o,
  input  logic [NumPorts-1:0][AxiDataWidth-1:0]       cl_w_data_i,
  input  logic [NumPorts-1:0][AxiStrbWidth-1:0]       cl_w_strb_i,
  input  logic [NumPorts-1:0]                         cl_w_last_i,

  // CLIENT B
  output logic [NumPorts-1:0]                         cl_b_valid_o,
  input  logic [NumPorts-1:0]                         cl_b_ready_i,
  output logic [NumPorts-1:0][AxiIdWidth-1:0]         cl_b_id_o,
  output logic [NumPorts-1:0][1:0]                    cl_b_resp_o,

  // CLIENT AR
  input  logic [NumPorts-1:0]                         cl_ar_valid_i,
  output logic [NumPorts-1:0]                         cl_ar_ready_o,
  input  logic [NumPorts-1:0][AxiIdWidth-1:0]         cl_ar_id_i,
  input  logic [NumPorts-1:0][AxiAddrWidth-1:0]       cl_ar_addr_i,
  input  logic [NumPorts-1:0][7:0]                    cl_ar_len_i,
  input  logic [NumPorts-1:0][2:0]                    cl_ar_size_i,
  input  logic [NumPorts-1:0][1:0]                    cl_ar_burst_i,
  input  logic [NumPorts-1:0]                         cl_ar_lock_i,
  input  logic [NumPorts-1:0][AxiUserWidth-1:0]       cl_ar_user_i,

  // CLIENT R
  output logic [NumPorts-1:0]                         cl_r_valid_o,
  input  logic [NumPorts-1:0]                         cl_r_ready_i,
  output logic [NumPorts-1:0][AxiIdWidth-1:0]         cl_r_id_o,
  output logic [NumPorts-1:0][AxiDataWidth-1:0]       cl_r_data_o,
  output logic [NumPorts-1:0][1:0]                    cl_r_resp_o,
  output logic [NumPorts-1:0]                         cl_r_last_o,

  // HOST LINK
  input  logic                                        host_link_ready_i,
  output logic                                        host_link_ready_o,
  input  logic                                        hreq_valid_i,
  input  logic [$bits(hreq_msg_t)-1:0]                hreq_i,
  output logic                                        hreq_credit_o,
  input  logic                                        hwb_valid_i,
  input  logic [$bits(hwb_msg_t)-1:0]                 hwb_i,
  output logic                                        hwb_credit_o,
  input  logic                                        hrsp_valid_i,
  input  logic [$bits(hrsp_msg_t)-1:0]                hrsp_i,
  output logic                                        hrsp_credit_o,
  input  logic                                        hdat_valid_i,
  input  logic [$bits(hdat_msg_t)-1:0]                hdat_i,
  output logic                                        hdat_credit_o,
  output logic                                        dbi_valid_o,
  output logic [$bits(dbi_msg_t)-1:0]                 dbi_o,
  input  logic                                        dbi_credit_i,
  output logic                                        drsp_valid_o,
  output logic [$bits(drsp_msg_t)-1:0]                drsp_o,
  input  logic                                        drsp_credit_i,
  output logic                                        ddat_valid_o,
  output logic [$bits(ddat_msg_t)-1:0]                ddat_o,
  input  logic                                        ddat_credit_i,

  // MEMORY AW
  output logic [NumSlices-1:0]                        mem_aw_valid_o,
  input  logic [NumSlices-1:0]                        mem_aw_ready_i,
  output logic [NumSlices-1:0][MemIdWidth-1:0]        mem_aw_id_o,
  output logic [NumSlices-1:0][AxiAddrWidth-1:0]      mem_aw_addr_o,
  output logic [NumSlices-1:0][7:0]                   mem_aw_len_o,
  output logic [NumSlices-1:0][2:0]                   mem_aw_size_o,
  output logic [NumSlices-1:0][1:0]                   mem_aw_burst_o,

  // MEMORY W
  output logic [NumSlices-1:0]                        mem_w_valid_o,
  input  logic [NumSlices-1:0]                        mem_w_ready_i,
  output logic [NumSlices-1:0][AxiDataWidth-1:0]      mem_w_data_o,
  output logic [NumSlices-1:0][AxiStrbWidth-1:0]      mem_w_strb_o,
  output logic [NumSlices-1:0]                        mem_w_last_o,
  output logic [NumSlices-1:0]                        mem_w_poison_o,

  // MEMORY B
  input  logic [NumSlices-1:0]                        mem_b_valid_i,
  output logic [NumSlices-1:0]                        mem_b_ready_o,
  input  logic [NumSlices-1:0][MemIdWidth-1:0]        mem_b_id_i,
  input  logic [NumSlices-1:0][1:0]                   mem_b_resp_i,

  // MEMORY AR
  output logic [NumSlices-1:0]                        mem_ar_valid_o,
  input  logic [NumSlices-1:0]                        mem_ar_ready_i,
  output logic [NumSlices-1:0][MemIdWidth-1:0]        mem_ar_id_o,
  output logic [NumSlices-1:0][AxiAddrWidth-1:0]      mem_ar_addr_o,
  output logic [NumSlices-1:0][7:0]                   mem_ar_len_o,
  output logic [NumSlices-1:0][2:0]                   mem_ar_size_o,
  output logic [NumSlices-1:0][1:0]                   mem_ar_burst_o,

  // MEMORY R
  input  logic [NumSlices-1:0]                        mem_r_valid_i,
  output logic [NumSlices-1:0]                        mem_r_ready_o,
  input  logic [NumSlices-1:0][MemIdWidth-1:0]        mem_r_id_i,
  input  logic [NumSlices-1:0][AxiDataWidth-1:0]      mem_r_data_i,
  input  logic [NumSlices-1:0][1:0]                   mem_r_resp_i,
  input  logic [NumSlices-1:0]                        mem_r_last_i,
  input  logic [NumSlices-1:0]                        mem_r_poison_i,

  // APB
  input  logic                                        apb_psel_i,
  input  logic                                        apb_penable_i,
  input  logic                                        apb_pwrite_i,
  input  logic [15:0]                                 apb_paddr_i,
  input  logic [31:0]                                 apb_pwdata_i,
  input  logic [3:0]                                  apb_pstrb_i,
  input  logic [2:0]                                  apb_pprot_i,
  output logic                                        apb_pready_o,
  output logic [31:0]                                 apb_prdata_o,
  output logic                                        apb_pslverr_o,

  output logic                                        irq_o
);

  // STRUCT PORTS
  axi_ax_t [NumPorts-1:0] cl_aw;
  axi_w_t  [NumPorts-1:0] cl_w;
  axi_b_t  [NumPorts-1:0] cl_b;
  axi_ax_t [NumPorts-1:0] cl_ar;
  axi_r_t  [NumPorts-1:0] cl_r;

  mem_ax_t [NumSlices-1:0] mem_aw;
  mem_w_t  [NumSlices-1:0] mem_w;
  mem_b_t  [NumSlices-1:0] mem_b;
  mem_ax_t [NumSlices-1:0] mem_ar;
  mem_r_t  [NumSlices-1:0] mem_r;

  hreq_msg_t hreq;
  hwb_msg_t  hwb;
  hrsp_msg_t hrsp;
  hdat_msg_t hdat;
  dbi_msg_t  dbi;
  drsp_msg_t drsp;
  ddat_msg_t ddat;

  // CLIENT FIELDS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_client
    always_comb begin
      cl_aw[p]       = '0;
      cl_aw[p].id    = cl_aw_id_i[p];
      cl_aw[p].addr  = cl_aw_addr_i[p];
      cl_aw[p].len   = cl_aw_len_i[p];
      cl_aw[p].size  = cl_aw_size_i[p];
      cl_aw[p].burst = axi_burst_e'(cl_aw_burst_i[p]);
      cl_aw[p].lock  = cl_aw_lock_i[p];
      cl_aw[p].cache = 4'b0011;
      cl_aw[p].user  = cl_aw_user_i[p];

      cl_ar[p]       = '0;
      cl_ar[p].id    = cl_ar_id_i[p];
      cl_ar[p].addr  = cl_ar_addr_i[p];
      cl_ar[p].len   = cl_ar_len_i[p];
      cl_ar[p].size  = cl_ar_size_i[p];
      cl_ar[p].burst = axi_burst_e'(cl_ar_burst_i[p]);
      cl_ar[p].lock  = cl_ar_lock_i[p];
      cl_ar[p].cache = 4'b0011;
      cl_ar[p].user  = cl_ar_user_i[p];

      cl_w[p].data   = cl_w_data_i[p];
      cl_w[p].strb   = cl_w_strb_i[p];
      cl_w[p].last   = cl_w_last_i[p];
    end

    assign cl_b_id_o[p]   = cl_b[p].id;
    assign cl_b_resp_o[p] = cl_b[p].resp;
    assign cl_r_id_o[p]   = cl_r[p].id;
    assign cl_r_data_o[p] = cl_r[p].data;
    assign cl_r_resp_o[p] = cl_r[p].resp;
    assign cl_r_last_o[p] = cl_r[p].last;
  end

  // MEMORY FIELDS
  for (genvar s = 0; s < NumSlices; s++) begin : gen_memory
    assign mem_aw_id_o[s]    = mem_aw[s].id;
    assign mem_aw_addr_o[s]  = mem_aw[s].addr;
    assign mem_aw_len_o[s]   = mem_aw[s].len;
    assign mem_aw_size_o[s]  = mem_aw[s].size;
    assign mem_aw_burst_o[s] = mem_aw[s].burst;
    assign mem_w_data_o[s]   = mem_w[s].data;
    assign mem_w_strb_o[s]   = mem_w[s].strb;
    assign mem_w_last_o[s]   = mem_w[s].last;
    assign mem_w_poison_o[s] = mem_w[s].poison;
    assign mem_ar_id_o[s]    = mem_ar[s].id;
    assign mem_ar_addr_o[s]  = mem_ar[s].addr;
    assign mem_ar_len_o[s]   = mem_ar[s].len;
    assign mem_ar_size_o[s]  = mem_ar[s].size;
    assign mem_ar_burst_o[s] = mem_ar[s].burst;

    always_comb begin
      mem_b[s].id     = mem_b_id_i[s];
      mem_b[s].resp   = axi_resp_e'(mem_b_resp_i[s]);
      mem_r[s].id     = mem_r_id_i[s];
      mem_r[s].data   = mem_r_data_i[s];
      mem_r[s].resp   = axi_resp_e'(mem_r_resp_i[s]);
      mem_r[s].last   = mem_r_last_i[s];
      mem_r[s].poison = mem_r_poison_i[s];
    end
  end

  // HOST FIELDS
  assign hreq   = hreq_msg_t'(hreq_i);
  assign hwb    = hwb_msg_t'(hwb_i);
  assign hrsp   = hrsp_msg_t'(hrsp_i);
  assign hdat   = hdat_msg_t'(hdat_i);
  assign dbi_o  = dbi;
  assign drsp_o = drsp;
  assign ddat_o = ddat;

  // DUT
  ia_llc_top #(
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cl_aw_valid_i    (cl_aw_valid_i),
    .cl_aw_ready_o    (cl_aw_ready_o),
    .cl_aw_i          (cl_aw),
    .cl_w_valid_i     (cl_w_valid_i),
    .cl_w_ready_o     (cl_w_ready_o),
    .cl_w_i           (cl_w),
    .cl_b_valid_o     (cl_b_valid_o),
    .cl_b_ready_i     (cl_b_ready_i),
    .cl_b_o           (cl_b),
    .cl_ar_valid_i    (cl_ar_valid_i),
    .cl_ar_ready_o    (cl_ar_ready_o),
    .cl_ar_i          (cl_ar),
    .cl_r_valid_o     (cl_r_valid_o),
    .cl_r_ready_i     (cl_r_ready_i),
    .cl_r_o           (cl_r),
    .host_link_ready_i(host_link_ready_i),
    .host_link_ready_o(host_link_ready_o),
    .hreq_valid_i     (hreq_valid_i),
    .hreq_i           (hreq),
    .hreq_credit_o    (hreq_credit_o),
    .hwb_valid_i      (hwb_valid_i),
    .hwb_i            (hwb),
    .hwb_credit_o     (hwb_credit_o),
    .hrsp_valid_i     (hrsp_valid_i),
    .hrsp_i           (hrsp),
    .hrsp_credit_o    (hrsp_credit_o),
    .hdat_valid_i     (hdat_valid_i),
    .hdat_i           (hdat),
    .hdat_credit_o    (hdat_credit_o),
    .dbi_valid_o      (dbi_valid_o),
    .dbi_o            (dbi),
    .dbi_credit_i     (dbi_credit_i),
    .drsp_valid_o     (drsp_valid_o),
    .drsp_o           (drsp),
    .drsp_credit_i    (drsp_credit_i),
    .ddat_valid_o     (ddat_valid_o),
    .ddat_o           (ddat),
    .ddat_credit_i    (ddat_credit_i),
    .mem_aw_valid_o   (mem_aw_valid_o),
    .mem_aw_ready_i   (mem_aw_ready_i),
    .mem_aw_o         (mem_aw),
    .mem_w_valid_o    (mem_w_valid_o),
    .mem_w_ready_i    (mem_w_ready_i),
    .mem_w_o          (mem_w),
    .mem_b_valid_i    (mem_b_valid_i),
    .mem_b_ready_o    (mem_b_ready_o),
    .mem_b_i          (mem_b),
    .mem_ar_valid_o   (mem_ar_valid_o),
    .mem_ar_ready_i   (mem_ar_ready_i),
    .mem_ar_o         (mem_ar),
    .mem_r_valid_i    (mem_r_valid_i),
    .mem_r_ready_o    (mem_r_ready_o),
    .mem_r_i          (mem_r),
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

`ifndef SYNTHESIS
  // BACKDOOR
  // The harness reaches the tag and data RAMs of every slice and bank through these tasks.
  localparam int unsigned TagRowWidth = TagRowBits;
  localparam int unsigned DataLineWidth = LineCodeBits;

  export "DPI-C" task tb_tag_read;
  export "DPI-C" task tb_tag_write;
  export "DPI-C" task tb_tag_flip;
  export "DPI-C" task tb_data_read;
  export "DPI-C" task tb_data_write;
  export "DPI-C" task tb_data_flip;

  task automatic tb_tag_read(input int slice, input int bank, input int addr, output bit [TagRowWidth-1:0] row);
    row = '0;
    case (slice * NumBanks + bank)
      0: row = u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_read(addr);
      1: row = u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_read(addr);
      2: row = u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_read(addr);
      3: row = u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_read(addr);
      4: row = u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_read(addr);
      5: row = u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_read(addr);
      6: row = u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_read(addr);
      7: row = u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_read(addr);
      8: row = u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_read(addr);
      9: row = u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_read(addr);
      10: row = u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_read(addr);
      11: row = u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_read(addr);
      12: row = u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_read(addr);
      13: row = u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_read(addr);
      14: row = u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_read(addr);
      15: row = u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_read(addr);
      16: row = u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_read(addr);
      17: row = u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_read(addr);
      18: row = u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_read(addr);
      19: row = u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_read(addr);
      20: row = u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_read(addr);
      21: row = u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_read(addr);
      22: row = u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_read(addr);
      23: row = u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_read(addr);
      24: row = u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_read(addr);
      25: row = u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_read(addr);
      26: row = u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_read(addr);
      27: row = u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_read(addr);
      28: row = u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_read(addr);
      29: row = u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_read(addr);
      30: row = u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_read(addr);
      31: row = u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_read(addr);
      default: row = '0;
    endcase
  endtask

  task automatic tb_tag_write(input int slice, input int bank, input int addr, input bit [TagRowWidth-1:0] row);
    case (slice * NumBanks + bank)
      0: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_write(addr, row);
      1: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_write(addr, row);
      2: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_write(addr, row);
      3: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_write(addr, row);
      4: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_write(addr, row);
      5: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_write(addr, row);
      6: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_write(addr, row);
      7: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_write(addr, row);
      8: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_write(addr, row);
      9: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_write(addr, row);
      10: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_write(addr, row);
      11: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_write(addr, row);
      12: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_write(addr, row);
      13: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_write(addr, row);
      14: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_write(addr, row);
      15: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_write(addr, row);
      16: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_write(addr, row);
      17: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_write(addr, row);
      18: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_write(addr, row);
      19: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_write(addr, row);
      20: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_write(addr, row);
      21: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_write(addr, row);
      22: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_write(addr, row);
      23: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_write(addr, row);
      24: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_write(addr, row);
      25: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_write(addr, row);
      26: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_write(addr, row);
      27: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_write(addr, row);
      28: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_write(addr, row);
      29: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_write(addr, row);
      30: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_write(addr, row);
      31: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_write(addr, row);
      default: ;
    endcase
  endtask

  task automatic tb_tag_flip(input int slice, input int bank, input int addr, input int position);
    case (slice * NumBanks + bank)
      0: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_flip(addr, position);
      1: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_flip(addr, position);
      2: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_flip(addr, position);
      3: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_flip(addr, position);
      4: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_flip(addr, position);
      5: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_flip(addr, position);
      6: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_flip(addr, position);
      7: u_dut.gen_slice[0].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_flip(addr, position);
      8: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_flip(addr, position);
      9: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_flip(addr, position);
      10: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_flip(addr, position);
      11: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_flip(addr, position);
      12: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_flip(addr, position);
      13: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_flip(addr, position);
      14: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_flip(addr, position);
      15: u_dut.gen_slice[1].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_flip(addr, position);
      16: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_flip(addr, position);
      17: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_flip(addr, position);
      18: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_flip(addr, position);
      19: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_flip(addr, position);
      20: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_flip(addr, position);
      21: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_flip(addr, position);
      22: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_flip(addr, position);
      23: u_dut.gen_slice[2].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_flip(addr, position);
      24: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[0].u_ram.backdoor_flip(addr, position);
      25: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[1].u_ram.backdoor_flip(addr, position);
      26: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[2].u_ram.backdoor_flip(addr, position);
      27: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[3].u_ram.backdoor_flip(addr, position);
      28: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[4].u_ram.backdoor_flip(addr, position);
      29: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[5].u_ram.backdoor_flip(addr, position);
      30: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[6].u_ram.backdoor_flip(addr, position);
      31: u_dut.gen_slice[3].u_slice.u_tag_array.gen_bank[7].u_ram.backdoor_flip(addr, position);
      default: ;
    endcase
  endtask

  task automatic tb_data_read(input int slice, input int bank, input int addr, output bit [DataLineWidth-1:0] line);
    line = '0;
    case (slice * NumBanks + bank)
      0: line = u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_read(addr);
      1: line = u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_read(addr);
      2: line = u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_read(addr);
      3: line = u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_read(addr);
      4: line = u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_read(addr);
      5: line = u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_read(addr);
      6: line = u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_read(addr);
      7: line = u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_read(addr);
      8: line = u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_read(addr);
      9: line = u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_read(addr);
      10: line = u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_read(addr);
      11: line = u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_read(addr);
      12: line = u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_read(addr);
      13: line = u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_read(addr);
      14: line = u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_read(addr);
      15: line = u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_read(addr);
      16: line = u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_read(addr);
      17: line = u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_read(addr);
      18: line = u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_read(addr);
      19: line = u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_read(addr);
      20: line = u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_read(addr);
      21: line = u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_read(addr);
      22: line = u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_read(addr);
      23: line = u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_read(addr);
      24: line = u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_read(addr);
      25: line = u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_read(addr);
      26: line = u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_read(addr);
      27: line = u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_read(addr);
      28: line = u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_read(addr);
      29: line = u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_read(addr);
      30: line = u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_read(addr);
      31: line = u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_read(addr);
      default: line = '0;
    endcase
  endtask

  task automatic tb_data_write(input int slice, input int bank, input int addr, input bit [DataLineWidth-1:0] line);
    case (slice * NumBanks + bank)
      0: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_write(addr, line);
      1: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_write(addr, line);
      2: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_write(addr, line);
      3: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_write(addr, line);
      4: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_write(addr, line);
      5: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_write(addr, line);
      6: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_write(addr, line);
      7: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_write(addr, line);
      8: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_write(addr, line);
      9: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_write(addr, line);
      10: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_write(addr, line);
      11: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_write(addr, line);
      12: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_write(addr, line);
      13: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_write(addr, line);
      14: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_write(addr, line);
      15: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_write(addr, line);
      16: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_write(addr, line);
      17: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_write(addr, line);
      18: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_write(addr, line);
      19: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_write(addr, line);
      20: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_write(addr, line);
      21: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_write(addr, line);
      22: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_write(addr, line);
      23: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_write(addr, line);
      24: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_write(addr, line);
      25: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_write(addr, line);
      26: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_write(addr, line);
      27: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_write(addr, line);
      28: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_write(addr, line);
      29: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_write(addr, line);
      30: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_write(addr, line);
      31: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_write(addr, line);
      default: ;
    endcase
  endtask

  task automatic tb_data_flip(input int slice, input int bank, input int addr, input int position);
    case (slice * NumBanks + bank)
      0: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_flip(addr, position);
      1: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_flip(addr, position);
      2: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_flip(addr, position);
      3: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_flip(addr, position);
      4: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_flip(addr, position);
      5: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_flip(addr, position);
      6: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_flip(addr, position);
      7: u_dut.gen_slice[0].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_flip(addr, position);
      8: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_flip(addr, position);
      9: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_flip(addr, position);
      10: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_flip(addr, position);
      11: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_flip(addr, position);
      12: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_flip(addr, position);
      13: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_flip(addr, position);
      14: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_flip(addr, position);
      15: u_dut.gen_slice[1].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_flip(addr, position);
      16: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_flip(addr, position);
      17: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_flip(addr, position);
      18: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_flip(addr, position);
      19: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_flip(addr, position);
      20: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_flip(addr, position);
      21: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_flip(addr, position);
      22: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_flip(addr, position);
      23: u_dut.gen_slice[2].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_flip(addr, position);
      24: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[0].u_ram.backdoor_flip(addr, position);
      25: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[1].u_ram.backdoor_flip(addr, position);
      26: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[2].u_ram.backdoor_flip(addr, position);
      27: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[3].u_ram.backdoor_flip(addr, position);
      28: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[4].u_ram.backdoor_flip(addr, position);
      29: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[5].u_ram.backdoor_flip(addr, position);
      30: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[6].u_ram.backdoor_flip(addr, position);
      31: u_dut.gen_slice[3].u_slice.u_data_array.gen_bank[7].u_ram.backdoor_flip(addr, position);
      default: ;
    endcase
  endtask

  // BUFFER BACKDOOR
  // Line buffer pools of the slices and reorder buffers of the client ports, read and flipped for error
  // injection. Rows are returned zero-extended, because the harness finds its data in them by search.
  localparam int unsigned BufRowWidth = 512;

  export "DPI-C" function tb_pool_rows;
  export "DPI-C" function tb_rob_rows;
  export "DPI-C" task tb_pool_read;
  export "DPI-C" task tb_pool_flip;
  export "DPI-C" task tb_rob_read;
  export "DPI-C" task tb_rob_flip;

  // rows of one bank, from the wrapper's own parameter
  function automatic int tb_pool_rows();
    return int'(u_dut.gen_slice[0].u_slice.u_miss_path.u_mem_if.gen_bank[0].u_ram.Depth);
  endfunction

  function automatic int tb_rob_rows();
    return int'(u_dut.u_fe.gen_port[0].u_port.u_rd.u_rob.gen_bank[0].u_ram.Depth);
  endfunction

  task automatic tb_pool_read(input int slice, input int bank, input int addr, output bit [BufRowWidth-1:0] row);
    row = '0;
    case (slice * 4 + bank)
      0: row = BufRowWidth'(u_dut.gen_slice[0].u_slice.u_miss_path.u_mem_if.gen_bank[0].u_ram.backdoor_read(addr));
      1: row = BufRowWidth'(u_dut.gen_slice[0].u_slice.u_miss_path.u_mem_if.gen_bank[1].u_ram.backdoor_read(addr));
      2: row = BufRowWidth'(u_dut.gen_slice[0].u_slice.u_miss_path.u_mem_if.gen_bank[2].u_ram.backdoor_read(addr));
      3: row = BufRowWidth'(u_dut.gen_slice[0].u_slice.u_miss_path.u_mem_if.gen_bank[3].u_ram.backdoor_read(addr));
      4: row = BufRowWidth'(u_dut.gen_slice[1].u_slice.u_miss_path.u_mem_if.gen_bank[0].u_ram.backdoor_read(addr));
      5: row = BufRowWidth'(u_dut.gen_slice[1].u_slice.u_miss_path.u_mem_if.gen_bank[1].u_ram.backdoor_read(addr));
      6: row = BufRowWidth'(u_dut.gen_slice[1].u_slice.u_miss_path.u_mem_if.gen_bank[2].u_ram.backdoor_read(addr));
      7: row = BufRowWidth'(u_dut.gen_slice[1].u_slice.u_miss_path.u_mem_if.gen_bank[3].u_ram.backdoor_read(addr));
      8: row = BufRowWidth'(u_dut.gen_slice[2].u_slice.u_miss_path.u_mem_if.gen_bank[0].u_ram.backdoor_read(addr));
      9: row = BufRowWidth'(u_dut.gen_slice[2].u_slice.u_miss_path.u_mem_if.gen_bank[1].u_ram.backdoor_read(addr));
      10: row = BufRowWidth'(u_dut.gen_slice[2].u_slice.u_miss_path.u_mem_if.gen_bank[2].u_ram.backdoor_read(addr));
      11: row = BufRowWidth'(u_dut.gen_slice[2].u_slice.u_miss_path.u_mem_if.gen_bank[3].u_ram.backdoor_read(addr));
      12: row = BufRowWidth'(u_dut.gen_slice[3].u_slice.u_miss_path.u_mem_if.gen_bank[0].u_ram.backdoor_read(addr));
      13: row = BufRowWidth'(u_dut.gen_slice[3].u_slice.u_miss_path.u_mem_if.gen_bank[1].u_ram.backdoor_read(addr));
      14: row = BufRowWidth'(u_dut.gen_slice[3].u_slice.u_miss_path.u_mem_if.gen_bank[2].u_ram.backdoor_read(addr));
      15: row = BufRowWidth'(u_dut.gen_slice[3].u_slice.u_miss_path.u_mem_if.gen_bank[3].u_ram.backdoor_read(addr));
      default: ;
    endcase
  endtask

  task automatic tb_pool_flip(input int slice, input int bank, input int addr, input int position);
    case (slice * 4 + bank)
      0: u_dut.gen_slice[0].u_slice.u_miss_path.u_mem_if.gen_bank[0].u_ram.backdoor_flip(addr, position);
      1: u_dut.gen_slice[0].u_slice.u_miss_path.u_mem_if.gen_bank[1].u_ram.backdoor_flip(addr, position);
      2: u_dut.gen_slice[0].u_slice.u_miss_path.u_mem_if.gen_bank[2].u_ram.backdoor_flip(addr, position);
      3: u_dut.gen_slice[0].u_slice.u_miss_path.u_mem_if.gen_bank[3].u_ram.backdoor_flip(addr, position);
      4: u_dut.gen_slice[1].u_slice.u_miss_path.u_mem_if.gen_bank[0].u_ram.backdoor_flip(addr, position);
      5: u_dut.gen_slice[1].u_slice.u_miss_path.u_mem_if.gen_bank[1].u_ram.backdoor_flip(addr, position);
      6: u_dut.gen_slice[1].u_slice.u_miss_path.u_mem_if.gen_bank[2].u_ram.backdoor_flip(addr, position);
      7: u_dut.gen_slice[1].u_slice.u_miss_path.u_mem_if.gen_bank[3].u_ram.backdoor_flip(addr, position);
      8: u_dut.gen_slice[2].u_slice.u_miss_path.u_mem_if.gen_bank[0].u_ram.backdoor_flip(addr, position);
      9: u_dut.gen_slice[2].u_slice.u_miss_path.u_mem_if.gen_bank[1].u_ram.backdoor_flip(addr, position);
      10: u_dut.gen_slice[2].u_slice.u_miss_path.u_mem_if.gen_bank[2].u_ram.backdoor_flip(addr, position);
      11: u_dut.gen_slice[2].u_slice.u_miss_path.u_mem_if.gen_bank[3].u_ram.backdoor_flip(addr, position);
      12: u_dut.gen_slice[3].u_slice.u_miss_path.u_mem_if.gen_bank[0].u_ram.backdoor_flip(addr, position);
      13: u_dut.gen_slice[3].u_slice.u_miss_path.u_mem_if.gen_bank[1].u_ram.backdoor_flip(addr, position);
      14: u_dut.gen_slice[3].u_slice.u_miss_path.u_mem_if.gen_bank[2].u_ram.backdoor_flip(addr, position);
      15: u_dut.gen_slice[3].u_slice.u_miss_path.u_mem_if.gen_bank[3].u_ram.backdoor_flip(addr, position);
      default: ;
    endcase
  endtask

  task automatic tb_rob_read(input int port, input int bank, input int addr, output bit [BufRowWidth-1:0] row);
    row = '0;
    case (port * 4 + bank)
      0: row = BufRowWidth'(u_dut.u_fe.gen_port[0].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_read(addr));
      1: row = BufRowWidth'(u_dut.u_fe.gen_port[0].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_read(addr));
      2: row = BufRowWidth'(u_dut.u_fe.gen_port[0].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_read(addr));
      3: row = BufRowWidth'(u_dut.u_fe.gen_port[0].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_read(addr));
      4: row = BufRowWidth'(u_dut.u_fe.gen_port[1].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_read(addr));
      5: row = BufRowWidth'(u_dut.u_fe.gen_port[1].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_read(addr));
      6: row = BufRowWidth'(u_dut.u_fe.gen_port[1].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_read(addr));
      7: row = BufRowWidth'(u_dut.u_fe.gen_port[1].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_read(addr));
      8: row = BufRowWidth'(u_dut.u_fe.gen_port[2].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_read(addr));
      9: row = BufRowWidth'(u_dut.u_fe.gen_port[2].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_read(addr));
      10: row = BufRowWidth'(u_dut.u_fe.gen_port[2].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_read(addr));
      11: row = BufRowWidth'(u_dut.u_fe.gen_port[2].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_read(addr));
      12: row = BufRowWidth'(u_dut.u_fe.gen_port[3].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_read(addr));
      13: row = BufRowWidth'(u_dut.u_fe.gen_port[3].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_read(addr));
      14: row = BufRowWidth'(u_dut.u_fe.gen_port[3].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_read(addr));
      15: row = BufRowWidth'(u_dut.u_fe.gen_port[3].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_read(addr));
      16: row = BufRowWidth'(u_dut.u_fe.gen_port[4].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_read(addr));
      17: row = BufRowWidth'(u_dut.u_fe.gen_port[4].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_read(addr));
      18: row = BufRowWidth'(u_dut.u_fe.gen_port[4].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_read(addr));
      19: row = BufRowWidth'(u_dut.u_fe.gen_port[4].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_read(addr));
      20: row = BufRowWidth'(u_dut.u_fe.gen_port[5].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_read(addr));
      21: row = BufRowWidth'(u_dut.u_fe.gen_port[5].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_read(addr));
      22: row = BufRowWidth'(u_dut.u_fe.gen_port[5].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_read(addr));
      23: row = BufRowWidth'(u_dut.u_fe.gen_port[5].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_read(addr));
      24: row = BufRowWidth'(u_dut.u_fe.gen_port[6].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_read(addr));
      25: row = BufRowWidth'(u_dut.u_fe.gen_port[6].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_read(addr));
      26: row = BufRowWidth'(u_dut.u_fe.gen_port[6].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_read(addr));
      27: row = BufRowWidth'(u_dut.u_fe.gen_port[6].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_read(addr));
      28: row = BufRowWidth'(u_dut.u_fe.gen_port[7].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_read(addr));
      29: row = BufRowWidth'(u_dut.u_fe.gen_port[7].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_read(addr));
      30: row = BufRowWidth'(u_dut.u_fe.gen_port[7].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_read(addr));
      31: row = BufRowWidth'(u_dut.u_fe.gen_port[7].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_read(addr));
      default: ;
    endcase
  endtask

  task automatic tb_rob_flip(input int port, input int bank, input int addr, input int position);
    case (port * 4 + bank)
      0: u_dut.u_fe.gen_port[0].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_flip(addr, position);
      1: u_dut.u_fe.gen_port[0].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_flip(addr, position);
      2: u_dut.u_fe.gen_port[0].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_flip(addr, position);
      3: u_dut.u_fe.gen_port[0].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_flip(addr, position);
      4: u_dut.u_fe.gen_port[1].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_flip(addr, position);
      5: u_dut.u_fe.gen_port[1].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_flip(addr, position);
      6: u_dut.u_fe.gen_port[1].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_flip(addr, position);
      7: u_dut.u_fe.gen_port[1].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_flip(addr, position);
      8: u_dut.u_fe.gen_port[2].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_flip(addr, position);
      9: u_dut.u_fe.gen_port[2].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_flip(addr, position);
      10: u_dut.u_fe.gen_port[2].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_flip(addr, position);
      11: u_dut.u_fe.gen_port[2].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_flip(addr, position);
      12: u_dut.u_fe.gen_port[3].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_flip(addr, position);
      13: u_dut.u_fe.gen_port[3].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_flip(addr, position);
      14: u_dut.u_fe.gen_port[3].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_flip(addr, position);
      15: u_dut.u_fe.gen_port[3].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_flip(addr, position);
      16: u_dut.u_fe.gen_port[4].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_flip(addr, position);
      17: u_dut.u_fe.gen_port[4].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_flip(addr, position);
      18: u_dut.u_fe.gen_port[4].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_flip(addr, position);
      19: u_dut.u_fe.gen_port[4].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_flip(addr, position);
      20: u_dut.u_fe.gen_port[5].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_flip(addr, position);
      21: u_dut.u_fe.gen_port[5].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_flip(addr, position);
      22: u_dut.u_fe.gen_port[5].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_flip(addr, position);
      23: u_dut.u_fe.gen_port[5].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_flip(addr, position);
      24: u_dut.u_fe.gen_port[6].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_flip(addr, position);
      25: u_dut.u_fe.gen_port[6].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_flip(addr, position);
      26: u_dut.u_fe.gen_port[6].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_flip(addr, position);
      27: u_dut.u_fe.gen_port[6].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_flip(addr, position);
      28: u_dut.u_fe.gen_port[7].u_port.u_rd.u_rob.gen_bank[0].u_ram.backdoor_flip(addr, position);
      29: u_dut.u_fe.gen_port[7].u_port.u_rd.u_rob.gen_bank[1].u_ram.backdoor_flip(addr, position);
      30: u_dut.u_fe.gen_port[7].u_port.u_rd.u_rob.gen_bank[2].u_ram.backdoor_flip(addr, position);
      31: u_dut.u_fe.gen_port[7].u_port.u_rd.u_rob.gen_bank[3].u_ram.backdoor_flip(addr, position);
      default: ;
    endcase
  endtask

  // HOST CLAIM PROBE
  // Passes and lock releases of one watched line, from which a test checks the wait bound of host requests
  // whose line is resident. The slice grants its host requests one at a time, so one record is open at a time.
  localparam int unsigned ClaimRecords = 64;
  localparam int unsigned ClaimFields  = 9;

  export "DPI-C" task tb_claim_watch;
  export "DPI-C" function tb_claim_count;
  export "DPI-C" function tb_claim_field;
  export "DPI-C" function tb_claim_client_starts;

  la_t                  claim_watch;
  logic                 claim_on = 1'b0;
  int                   claim_epoch = 0;       // bumped by each new watch
  int                   claim_seen = 0;
  logic                 claim_open = 1'b0;
  longint               probe_cycle = 0;
  longint               claim_cur[ClaimFields];
  longint               claim_rec[ClaimRecords][ClaimFields];
  int                   claim_count = 0;
  logic [NumSlices-1:0] pr_arrive;
  logic [NumSlices-1:0] pr_pass;
  logic [NumSlices-1:0] pr_grant;
  logic [NumSlices-1:0] pr_free;
  logic [NumSlices-1:0] pr_start;
  logic [NumSlices-1:0] pr_snoop;
  logic [NumSlices-1:0] pr_answer;
  logic [NumSlices-1:0] pr_turn;       // the slice's clients have a turn
  logic [NumSlices-1:0] pr_access;     // a client access of the line starts
  longint               client_starts = 0;

  // fields of a record
  localparam int unsigned FArrive = 0;  // the request reaches its slice
  localparam int unsigned FFirst  = 1;  // its first pass at the decision stage
  localparam int unsigned FFree   = 2;  // last release of a lock on the line before the grant
  localparam int unsigned FSnoop  = 3;  // the pass that sends its back-invalidates
  localparam int unsigned FAnswer = 4;  // the pass that takes the last answer
  localparam int unsigned FGrant  = 5;  // the granting pass
  localparam int unsigned FStarts = 6;  // client transactions started on the line after FClaimFrom
  localparam int unsigned FClaimFrom = 7;  // its first pass made with no turn of the clients in its slice
  localparam int unsigned FTurn   = 8;  // 1 when a pass of the request met a turn

  task automatic tb_claim_watch(input longint line);
    claim_watch = la_t'(line);
    claim_on    = 1'b1;
    claim_epoch = claim_epoch + 1;
  endtask

  function automatic int tb_claim_count();
    return (claim_seen == claim_epoch) ? claim_count : 0;
  endfunction

  function automatic longint tb_claim_field(input int index, input int field);
    return claim_rec[index][field];
  endfunction

  function automatic longint tb_claim_client_starts();
    return client_starts;
  endfunction

  for (genvar s = 0; s < NumSlices; s++) begin : gen_claim_probe
    assign pr_arrive[s] = u_dut.gen_slice[s].u_slice.u_pipe.hreq_valid_i
                          && (u_dut.gen_slice[s].u_slice.u_pipe.u_arb.hreq_line == claim_watch);
    assign pr_pass[s]   = u_dut.gen_slice[s].u_slice.u_pipe.p2_valid
                          && (u_dut.gen_slice[s].u_slice.u_pipe.p2_src == ia_slice_pkg::SrcHreq)
                          && (u_dut.gen_slice[s].u_slice.u_pipe.p2_req.line == claim_watch);
    assign pr_grant[s]  = pr_pass[s] && u_dut.gen_slice[s].u_slice.u_pipe.hreq_ready_o;
    assign pr_turn[s]   = u_dut.gen_slice[s].u_slice.u_pipe.u_dec.turn;
    assign pr_access[s] = u_dut.gen_slice[s].u_slice.u_pipe.p2_valid
                          && (u_dut.gen_slice[s].u_slice.u_pipe.p2_src == ia_slice_pkg::SrcClient)
                          && (u_dut.gen_slice[s].u_slice.u_pipe.p2_req.line == claim_watch)
                          && (u_dut.gen_slice[s].u_slice.u_pipe.alloc_valid_o
                              || u_dut.gen_slice[s].u_slice.u_pipe.u_dec.do_read_hit);
    assign pr_snoop[s]  = pr_pass[s] && u_dut.gen_slice[s].u_slice.u_pipe.u_host.commit
                          && u_dut.gen_slice[s].u_slice.u_pipe.u_host.main_out.dbi_valid;
    assign pr_answer[s] = u_dut.gen_slice[s].u_slice.u_pipe.hrsp_ready_o
                          && (u_dut.gen_slice[s].u_slice.u_pipe.p2_req.line == claim_watch);
    assign pr_free[s]   = (u_dut.gen_slice[s].u_slice.u_pipe.release_i
                           && (u_dut.gen_slice[s].u_slice.u_pipe.release_line_i == claim_watch))
                          || (u_dut.gen_slice[s].u_slice.u_pipe.hold_rel_valid
                              && u_dut.gen_slice[s].u_slice.u_pipe.hold_rel_taken
                              && (u_dut.gen_slice[s].u_slice.u_pipe.hold_rel_line == claim_watch));
    // a tracker entry or a snoop of a client pass on the line, or its eviction by a client miss
    assign pr_start[s]  = u_dut.gen_slice[s].u_slice.u_pipe.p2_valid
                          && (u_dut.gen_slice[s].u_slice.u_pipe.p2_src == ia_slice_pkg::SrcClient)
                          && ((u_dut.gen_slice[s].u_slice.u_pipe.p2_req.line == claim_watch
                               && (u_dut.gen_slice[s].u_slice.u_pipe.alloc_valid_o
                                   || (u_dut.gen_slice[s].u_slice.u_pipe.u_host.commit
                                       && u_dut.gen_slice[s].u_slice.u_pipe.u_host.main_out.dbi_valid)))
                              || (u_dut.gen_slice[s].u_slice.u_pipe.alloc_valid_o
                                  && u_dut.gen_slice[s].u_slice.u_pipe.alloc_o.victim_valid
                                  && (u_dut.gen_slice[s].u_slice.u_pipe.alloc_o.victim_line == claim_watch))
                              || (u_dut.gen_slice[s].u_slice.u_pipe.evict_valid
                                  && (u_dut.gen_slice[s].u_slice.u_pipe.victim_line == claim_watch)));
  end

  // With +claim_trace every event of the watched line is printed.
  logic                 claim_trace = 1'b0;
  logic [NumSlices-1:0] pr_client;
  logic [NumSlices-1:0] pr_wait_line;
  logic [NumSlices-1:0] pr_wait_set;

  initial claim_trace = $test$plusargs("claim_trace");

  for (genvar s = 0; s < NumSlices; s++) begin : gen_claim_trace
    assign pr_client[s]    = u_dut.gen_slice[s].u_slice.u_pipe.p2_valid
                             && (u_dut.gen_slice[s].u_slice.u_pipe.p2_src == ia_slice_pkg::SrcClient)
                             && (u_dut.gen_slice[s].u_slice.u_pipe.p2_req.line == claim_watch);
    assign pr_wait_line[s] = u_dut.gen_slice[s].u_slice.u_pipe.rq_wake_line;
    assign pr_wait_set[s]  = u_dut.gen_slice[s].u_slice.u_pipe.rq_wake_set;
  end

  always @(posedge clk_i) begin
    if (claim_on && claim_trace) begin
      for (int s = 0; s < NumSlices; s++) begin
        if (pr_arrive[s] && !claim_open) $display("claim_trace %0d: host request reaches slice %0d", probe_cycle, s);
        if (pr_pass[s]) begin
          $display("claim_trace %0d: host request pass, %s", probe_cycle,
                   pr_grant[s] ? "granted" : (pr_snoop[s] ? "snoops" : "waits"));
        end
        if (pr_client[s]) begin
          $display("claim_trace %0d: client pass, %s", probe_cycle,
                   pr_start[s] ? "starts" : (pr_wait_line[s] ? "waits for the line"
                                           : (pr_wait_set[s] ? "waits for the set" : "other")));
        end
        if (pr_free[s]) $display("claim_trace %0d: lock released", probe_cycle);
        if (pr_answer[s]) $display("claim_trace %0d: answer taken", probe_cycle);
      end
    end
  end

  always @(posedge clk_i) begin
    probe_cycle <= probe_cycle + 1;
    if (claim_on && (pr_access != '0)) client_starts <= client_starts + 1;
    if (claim_seen != claim_epoch) begin
      claim_seen  <= claim_epoch;
      claim_open  <= 1'b0;
      claim_count <= 0;
    end else if (claim_on && !claim_open && (pr_arrive != '0)) begin
      claim_open <= 1'b1;
      claim_cur[FArrive] <= probe_cycle;
      claim_cur[FFirst]  <= -1;
      claim_cur[FFree]   <= -1;
      claim_cur[FSnoop]  <= -1;
      claim_cur[FAnswer] <= -1;
      claim_cur[FGrant]  <= -1;
      claim_cur[FStarts] <= 0;
      claim_cur[FClaimFrom] <= -1;
      claim_cur[FTurn] <= 0;
    end
    if (claim_on && claim_open && (claim_seen == claim_epoch)) begin
      if ((pr_pass != '0) && (claim_cur[FFirst] < 0)) claim_cur[FFirst] <= probe_cycle;
      if ((pr_free != '0) && (claim_cur[FFirst] >= 0)) claim_cur[FFree] <= probe_cycle;
      if ((pr_start != '0) && (claim_cur[FClaimFrom] >= 0)) claim_cur[FStarts] <= claim_cur[FStarts] + 1;
      for (int s = 0; s < NumSlices; s++) begin
        if (pr_pass[s] && pr_turn[s]) claim_cur[FTurn] <= 1;
        if (pr_pass[s] && !pr_turn[s] && (claim_cur[FClaimFrom] < 0)) claim_cur[FClaimFrom] <= probe_cycle;
      end
      if ((pr_snoop != '0) && (claim_cur[FSnoop] < 0)) claim_cur[FSnoop] <= probe_cycle;
      if ((pr_answer != '0) && (claim_cur[FSnoop] >= 0)) claim_cur[FAnswer] <= probe_cycle;
      if (pr_grant != '0) begin
        claim_open <= 1'b0;
        if (claim_count < ClaimRecords) begin
          for (int f = 0; f < ClaimFields; f++) claim_rec[claim_count][f] <= claim_cur[f];
          if (claim_cur[FFirst] < 0) claim_rec[claim_count][FFirst] <= probe_cycle;
          if (claim_cur[FClaimFrom] < 0) claim_rec[claim_count][FClaimFrom] <= probe_cycle;
          claim_rec[claim_count][FGrant] <= probe_cycle;
          claim_count <= claim_count + 1;
        end
      end
    end
  end
`endif

endmodule
