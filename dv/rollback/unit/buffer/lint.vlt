`verilator_config
// Lint waivers of the epoch buffer and drain unit testbenches, each with its reason

// The model and sampling processes update their state with blocking assignments, so later
// statements of the same edge see the new value
lint_off -rule BLKSEQ -file "*dv/rollback/unit/buffer/tb_rb_*.sv"

// Random draws and loop indices are int and meet typed fields and enum error sources
lint_off -rule WIDTHEXPAND -file "*dv/rollback/unit/buffer/tb_rb_*.sv"
lint_off -rule WIDTHTRUNC -file "*dv/rollback/unit/buffer/tb_rb_*.sv"

// The testbenches sample whole structs and read the fields their checks need
lint_off -rule UNUSEDSIGNAL -file "*dv/rollback/unit/buffer/tb_rb_*.sv"
