// idn_gate_binds: the gate-level build's binds of the top-level bench (make gate-boot-test).
// The synthesized boot netlist keeps the buffer manager and the front end's tag table as
// modules of their own (hierarchical synthesis names a module after its instance path), with
// their RTL ports, so the resource probe binds to free_frames_o and busy_o there as
// dv/top/idn_dv_binds.sv does on the RTL. The release probe and the buffer bit-flip injector
// read RTL internals and are left out; the tests that use them do not run at gate level.
module idn_gate_binds;
endmodule

bind \idn_bufmgr$idn_top_boot.u_top_flat.u_top.u_bufmgr idn_dv_res_probe u_dv_frame_probe (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .free_frames_i        (32'(free_frames_o)),
    .free_frames_present_i(1'b1),
    .tags_busy_i          ('0),
    .tags_present_i       (1'b0)
);

bind \idn_fe_tagtab$idn_top_boot.u_top_flat.u_top.u_frontend.u_tagtab  idn_dv_res_probe
    u_dv_tag_probe (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .free_frames_i        ('0),
    .free_frames_present_i(1'b0),
    .tags_busy_i          (256'(busy_o)),
    .tags_present_i       (1'b1)
);
