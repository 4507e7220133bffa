// Checks every value of the C register header against the register package.
module tb_header;

  int errors;
  int checks;

  task automatic check_value(string name, longint unsigned header_value, longint unsigned expected);
    checks++;
    if (header_value != expected) begin
      errors++;
      $error("%s is %0h in the header and %0h in the register package", name, header_value,
             expected);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    `include "header_values.svh"
    if (cup_reg_pkg::MODECODE_TRACK != int'(cup_pkg::MODE_TRACK)
        || cup_reg_pkg::MODECODE_HOLDOVER != int'(cup_pkg::MODE_HOLDOVER)) begin
      errors++;
      $error("mode codes differ from cup_pkg");
    end
    if (errors == 0 && checks > 300) $display("PASS tb_header: %0d values", checks);
    else $error("FAIL tb_header: %0d errors in %0d values", errors, checks);
    $finish;
  end

endmodule
