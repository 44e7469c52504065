// Gate-level testbench scaffolding

  localparam integer REPORT_ERRORS = 10;

  reg clk;

  initial clk = 1'b0;
  always #1.176 clk = !clk;

  // Open the file named by +vectors, or fail the run
  task open_vectors(output integer file);
    reg [1023:0] vector_file;
    begin
      if (!$value$plusargs("vectors=%s", vector_file)) begin
        $display("GLS FAILED: no +vectors file given");
        $finish;
      end
      file = $fopen(vector_file, "r");
      if (file == 0) begin
        $display("GLS FAILED: cannot open %0s", vector_file);
        $finish;
      end
    end
  endtask

  // Close the vectors. A line that did not parse, a short line and lines beyond the capacity of
  // the bench all fail the run, because each would drop clocks silently.
  task close_vectors(input integer file, input integer lines, input integer fields,
                     input integer line_fields);
    begin
      if ((fields != line_fields && fields != -1) || $fgetc(file) != -1) begin
        $display("GLS FAILED: vectors unreadable or too long after line %0d", lines);
        $finish;
      end
      $fclose(file);
    end
  endtask

  // Count one error and print the first few of its kind
  task note_error(inout integer count, input string message);
    begin
      if (count < REPORT_ERRORS) $display("%0s", message);
      count = count + 1;
    end
  endtask

  // Print the verdict and stop
  task finish_run(input integer passed);
    begin
      if (passed) $display("GLS PASSED");
      else $display("GLS FAILED");
      $finish;
    end
  endtask
