// Replay of a faulty unit's outputs into the frame, for fault simulation
//
// With +FS_REPLAY=FILE +FS_UNIT=NAME the outputs of the named unit instance are forced to the
// values in FILE from its first cycle on. FILE starts with that cycle and the output width in
// decimal, then holds one hex value per cycle, all output ports concatenated in the
// recorder's order. Cycles count rising clock edges as the recorder does: the value of cycle k
// holds between edges k-1 and k. The force is never released, so the unit's own RTL plays no
// further part. The run ends after the last cycle of FILE, since a faulty frame can wait far
// longer than the good one.
module pdl_fs_replay;

  localparam int unsigned MAX_W = 4096;

  string unit;
  string path;
  int file;
  int first;
  int file_width;
  int width;
  int count;
  int unsigned edge_index;
  logic [MAX_W-1:0] values[$];
  logic [MAX_W-1:0] value;
  logic [MAX_W-1:0] word;
  bit active;

  initial begin
    active = 0;
    edge_index = 0;
    value = '0;
    if ($value$plusargs("FS_REPLAY=%s", path)) begin
      if (!$value$plusargs("FS_UNIT=%s", unit)) $fatal(1, "FS_REPLAY needs FS_UNIT");
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open the replay file %s", path);
      if ($fscanf(file, "%d %d", first, file_width) != 2) $fatal(1, "no header in %s", path);
      if (first < 1 || file_width < 1 || file_width > MAX_W)
        $fatal(1, "bad header in %s: cycle %0d, width %0d", path, first, file_width);
      while ($fscanf(file, "%h", word) == 1) values.push_back(word);
      if (!$feof(file)) $fatal(1, "unreadable value after %0d cycles in %s", values.size(), path);
      $fclose(file);
      count = values.size();
      if (count == 0) $fatal(1, "no values in %s", path);
      $display("FS_REPLAY %s from cycle %0d, %0d cycles of %0d bits", unit, first, count,
               file_width);
    end
  end

  always @(posedge pdl_frame_tb.clk) edge_index <= edge_index + 1;

  always @(edge_index) begin
    if (count > 0 && edge_index >= first + count) $finish;
    if (count > 0 && edge_index >= first && edge_index < first + count) begin
      value = values[edge_index-first];
      if (!active) begin
        active = 1;
        apply();
      end
    end
  end

  task automatic apply();
`include "pdl_fs_replay_units.svh"
  endtask

endmodule
