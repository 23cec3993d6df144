// Unit boundary recorder for fault simulation, bound into each faulted unit
//
// With +FS_RECORD=DIR every rising clock edge writes one line to DIR/<instance path>.txt: the
// unit's inputs and then its outputs in binary, as the unit's own flops see them at that edge.
// Binary keeps a known bit known beside an unknown one, which a hex digit would not.
// +FS_RECORD_ONLY=PATH keeps the unit recorders other than PATH quiet, frame ports always record.
module pdl_fs_probe #(
    parameter int unsigned IN_W  = 1,
    parameter int unsigned OUT_W = 1,
    parameter bit          PORTS = 1'b0
) (
    input logic             clk_i,
    input logic [ IN_W-1:0] in_i,
    input logic [OUT_W-1:0] out_i
);

  int file;
  string folder;
  string only;

  initial begin
    file = 0;
    if (!PORTS && $value$plusargs("FS_RECORD_ONLY=%s", only) && only != $sformatf("%m")) begin
      folder = "";
    end else if ($value$plusargs("FS_RECORD=%s", folder)) begin
      file = $fopen($sformatf("%s/%m.txt", folder), "w");
      if (file == 0) $fatal(1, "cannot open the boundary record of %m in %s", folder);
      $fwrite(file, "# in %0d out %0d\n", IN_W, OUT_W);
    end
  end

  always @(posedge clk_i) begin
    if (file != 0) $fwrite(file, "%b %b\n", in_i, out_i);
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule
