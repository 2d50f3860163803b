// Storage of ia_fe_rob: a beat read back is the half of the line last written to its slot, held halves included.
module ia_fe_rob_props
  import ia_llc_pkg::*;
  import ia_fe_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    wr_valid_i,
  input slot_t                   wr_slot_i,
  input logic [BeatsPerLine-1:0] wr_bit_i,   // data of each half, one bit followed
  input logic                    rd_valid_i,
  input slot_t                   rd_slot_i,
  input logic                    rd_half_i,
  input slot_t                   track_slot_i,  // tracked beat, held for the whole run
  input logic                    track_half_i
);

  logic [LineBits-1:0] wr_data;
  logic                hold_valid;
  logic                hold_half;
  logic                hold_parity;
  logic [BeatBits-1:0] rd_data;
  logic                rd_poison;
  logic                rd_corrected;
  logic                rd_uncorrected;

  // The rest of the data is zero because no control decision reads it.
  always_comb begin
    wr_data                   = '0;
    wr_data[0]                = wr_bit_i[0];
    wr_data[BeatBits]         = wr_bit_i[1];
  end

  ia_fe_rob u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wr_valid_i      (wr_valid_i),
    .wr_slot_i       (wr_slot_i),
    .wr_data_i       (wr_data),
    .wr_poison_i     ('0),
    .hold_valid_o    (hold_valid),
    .hold_half_o     (hold_half),
    .hold_parity_o   (hold_parity),
    .rd_valid_i      (rd_valid_i),
    .rd_slot_i       (rd_slot_i),
    .rd_half_i       (rd_half_i),
    .rd_data_o       (rd_data),
    .rd_poison_o     (rd_poison),
    .rd_corrected_o  (rd_corrected),
    .rd_uncorrected_o(rd_uncorrected)
  );

  // TRACKED BEAT
  // The bit last written to the tracked slot and half.
  logic  written_q;  // the slot has been written since reset
  logic  expect_q;
  logic  read_q;     // the tracked beat was read last cycle

  logic  track_write;
  logic  track_read;

  assign track_write = wr_valid_i && (wr_slot_i == track_slot_i);
  assign track_read  = rd_valid_i && (rd_slot_i == track_slot_i) && (rd_half_i == track_half_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      expect_q  <= 1'b0;
      read_q    <= 1'b0;
    end else begin
      if (track_write) begin
        written_q <= 1'b1;
        expect_q  <= wr_bit_i[track_half_i];
      end
      read_q <= track_read && written_q;
    end
  end

  // PROPERTY
  logic read_back;

  assign read_back = !read_q || (rd_data[0] == expect_q);

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // READER CONTRACT
  // The read side never has a line refused outright, keeps its reads off the
  // bank of a held half, and never reads a slot in the cycle its line is
  // written, because a slot is read only while present and written only
  // while absent.
  slot_t track_slot_q;
  logic  track_half_q;

  always_ff @(posedge clk_i) begin
    track_slot_q <= track_slot_i;
    track_half_q <= track_half_i;
  end

  always_comb begin
    if (!init_q) assume ((track_slot_i == track_slot_q) && (track_half_i == track_half_q));
    if (!init_q && rst_ni) begin
      assume (!wr_valid_i || !(rd_valid_i && (rd_slot_i[0] == wr_slot_i[0]) && hold_valid &&
                               (hold_parity == wr_slot_i[0]) && (hold_half != rd_half_i)));
      assume (!(rd_valid_i && hold_valid) || ({rd_half_i, rd_slot_i[0]} != {hold_half, hold_parity}));
      assume (!(rd_valid_i && wr_valid_i) || (rd_slot_i != wr_slot_i));
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assert (read_back);
      cover (read_q && hold_valid);
    end
  end
`else
  ReadBack : assert property (@(posedge clk_i) disable iff (!rst_ni) read_back);
`endif

endmodule
