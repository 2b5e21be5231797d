// Vector files, watchdog, compare and verdict of the unit testbenches, included in the module body

int errors = 0;
int cycles = 0;
int line = 0;
int max_clocks = 1_000_000;
int stim_fd;
int expect_fd;
string name;
string case_line;
logic [63:0] stim[];
logic [31:0] expected[];

// Watchdog
always @(posedge clk) begin
  cycles <= cycles + 1;
  if (cycles > max_clocks) begin
    $display("FAIL %s %0d errors (watchdog)", name, errors + 1);
    $finish;
  end
end

task automatic stop(input string reason);
  $display("FAIL %s %0d errors (%s)", name, errors + 1, reason);
  $finish;
endtask

task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
  if (got !== want) begin
    errors++;
    if (errors <= 20) $display("line %0d: %s is %h, expected %h", line + 1, what, got, want);
  end
endtask

// Detected word against the expected fields valid, index, bits, erase and tag from base on
task automatic check_detect(input string what, input sw_pkg::detect_word_t got, input int base);
  check({what, ".valid"}, 32'(got.valid), expected[base]);
  if (expected[base][0]) begin
    check({what, ".index"}, 32'(got.index), expected[base+1]);
    check({what, ".bits"}, 32'(got.bits), expected[base+2]);
    check({what, ".erase"}, 32'(got.erase), expected[base+3]);
    check({what, ".tag"}, 32'(got.tag), expected[base+4]);
  end
endtask

function automatic void set_clock_limit(input int default_clocks);
  max_clocks = default_clocks;
  void'($value$plusargs("max_clocks=%d", max_clocks));
endfunction

// Test name, clock limit and vector files from the plusargs, with the fields of a line
task automatic open_vectors(input string default_name, input int default_clocks,
                            input int stim_fields, input int expect_fields);
  string stim_path;
  string expect_path;
  if (!$value$plusargs("name=%s", name)) name = default_name;
  set_clock_limit(default_clocks);
  if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
    stop("missing +stim or +expect");
  end
  stim_fd   = $fopen(stim_path, "r");
  expect_fd = $fopen(expect_path, "r");
  if (stim_fd == 0 || expect_fd == 0) stop("cannot open vectors");
  stim = new[stim_fields];
  expected = new[expect_fields];
endtask

// Case file of commands from +cases
task automatic open_cases(input string test_name, input int default_clocks);
  string path;
  name = test_name;
  set_clock_limit(default_clocks);
  if (!$value$plusargs("cases=%s", path)) stop("no +cases");
  stim_fd = $fopen(path, "r");
  if (stim_fd == 0) stop({"cannot open ", path});
endtask

// The first count fields of stim, false at the end of the file
function automatic bit read_stim(input int count);
  int got = 0;
  for (int field = 0; field < count; field++) begin
    if ($fscanf(stim_fd, "%h", stim[field]) == 1) got++;
  end
  if (got == count) return 1;
  if (got != 0) begin
    errors++;
    $display("line %0d: unparsed vector line", line + 1);
  end
  return 0;
endfunction

function automatic bit read_expected(input int count);
  int got = 0;
  for (int field = 0; field < count; field++) begin
    if ($fscanf(expect_fd, "%h", expected[field]) == 1) got++;
  end
  if (got == count) return 1;
  errors++;
  $display("line %0d: unparsed expected line", line + 1);
  return 0;
endfunction

// One line of each file, false at the end of the stimulus
function automatic bit read_vectors();
  return read_stim(stim.size()) && read_expected(expected.size());
endfunction

// Next case line that is neither blank nor a comment, false at the end of the file
function automatic bit read_case();
  while ($fgets(case_line, stim_fd) != 0) begin
    line++;
    if (case_line.len() >= 2 && case_line[0] != "#") return 1;
  end
  return 0;
endfunction

task automatic report(input string detail = "");
  logic [31:0] extra;
  if (line == 0) begin
    errors++;
    $display("no vectors read");
  end
  if (expect_fd != 0 && $fscanf(expect_fd, "%h", extra) == 1) begin
    errors++;
    $display("expected file longer than the stimulus");
  end
  if (errors == 0) $display("PASS %s%s", name, detail);
  else $display("FAIL %s %0d errors", name, errors);
  $finish;
endtask
