// Included in the module of each accuracy testbench, which defines CHANNELS and MAX_BEAMS.

// STIMULUS
int beams;
int pass_en;
int snr_thr;
longint frames;
int remap[CHANNELS];
logic [31:0] mask[][24];

// RESULT
int errors = 0;
integer records_fd;
longint record_count = 0;
longint summary_count = 0;

function automatic void fail(string msg);
  errors++;
  $error("%s", msg);
endfunction

function automatic void read_header(string path);
  integer fd;
  string key;
  int value;
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  forever begin
    if ($fscanf(fd, "%s", key) != 1) $fatal(1, "%s ends without 'end'", path);
    if (key == "end") break;
    case (key)
      "beams": void'($fscanf(fd, "%d", beams));
      "pass_en": void'($fscanf(fd, "%d", pass_en));
      "snr_thr": void'($fscanf(fd, "%d", snr_thr));
      "frames": void'($fscanf(fd, "%d", frames));
      "remap":
      for (int c = 0; c < CHANNELS; c++)
      if ($fscanf(fd, "%d", remap[c]) != 1) $fatal(1, "short REMAP in %s", path);
      "mask": begin
        mask = new[beams];
        for (int b = 0; b < beams; b++)
        for (int w = 0; w < 24; w++)
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "short MASK in %s", path);
        else mask[b][w] = value;
      end
      default: $fatal(1, "unknown key '%s' in %s", key, path);
    endcase
  end
  $fclose(fd);
  if (beams < 1 || beams > MAX_BEAMS) $fatal(1, "beam count %0d", beams);
endfunction

// The folder named by +STIM, after its header is read.
function automatic string stimulus_folder();
  string stim;
  if (!$value$plusargs("STIM=%s", stim))
    $fatal(1, "+STIM=<folder of stim.hdr and stim.bin> is required");
  read_header({stim, "/stim.hdr"});
  return stim;
endfunction

function automatic void open_records(string folder);
  records_fd = $fopen({folder, "/records.txt"}, "w");
  if (records_fd == 0) $fatal(1, "cannot write %s/records.txt", folder);
endfunction

// last lines of the counter file
function automatic void write_record_counts(integer fd);
  $fdisplay(fd, "records %0d", record_count);
  $fdisplay(fd, "summaries %0d", summary_count);
endfunction

task automatic finish_run();
  if (summary_count == 0) fail("no summary record");
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", errors);
  $finish;
endtask
