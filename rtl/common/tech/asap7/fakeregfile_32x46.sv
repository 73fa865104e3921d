// fakeregfile_32x46: simulation model of the ASAP7 platform macro of this name: one read
// and one write port, 32 words of 46 bits, per-bit write mask. Pin names as in the
// platform's LEF and liberty files. Not a design module and not read by synthesis: the
// flow takes the macro as a black box from its liberty file.
// Behaviour assumed by idn_ram_2p_asap7: on a rising wclk with wen_in high, the bits of
// wdata_in selected by wmask_in are written at waddr_in; on a rising rclk with ren_in
// high, raddr_in is read into rdata_out, which holds otherwise. A read and a write of one
// address at the same edge (one clock on both ports) return the old data.
module fakeregfile_32x46 (
    input logic rclk,
    input logic ren_in,
    input logic [4:0] raddr_in,
    output logic [45:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in
);

  logic [45:0] mem[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
