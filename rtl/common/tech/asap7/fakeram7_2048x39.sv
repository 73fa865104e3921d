// fakeram7_2048x39: simulation model of the ASAP7 platform macro of this name: single port,
// 2048 words of 39 bits, no write mask. Pin names as in the platform's LEF and liberty
// files. Not a design module and not read by synthesis: the flow takes the macro as a
// black box from its liberty file.
// Behaviour assumed by idn_ram_1p_asap7: on a rising clk with ce_in high, we_in high
// writes wd_in at addr_in and we_in low reads addr_in into rd_out. rd_out holds on every
// other cycle (writes and idle cycles).
module fakeram7_2048x39 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [10:0] addr_in,
    input logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
