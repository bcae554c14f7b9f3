// Unit testbench of the request ingress, payload and data-handling builds side by side.
module tb_req_ingress;

  logic clk;
  bit   payload_done;
  bit   datahandling_done;
  int   payload_errors;
  int   datahandling_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_req_ingress_env #(
      .NUM_CLUSTERS(8),
      .NUM_IO_PORTS(2),
      .NAME        ("payload")
  ) u_payload (
      .clk   (clk),
      .done  (payload_done),
      .errors(payload_errors)
  );

  tb_req_ingress_env #(
      .NUM_CLUSTERS(4),
      .NUM_IO_PORTS(6),
      .NAME        ("data-handling")
  ) u_datahandling (
      .clk   (clk),
      .done  (datahandling_done),
      .errors(datahandling_errors)
  );

  initial begin
    wait (payload_done && datahandling_done);
    if (payload_errors + datahandling_errors == 0) begin
      $display("tb_req_ingress: PASS");
    end else begin
      $display("tb_req_ingress: FAIL (%0d errors)", payload_errors + datahandling_errors);
      $fatal(1, "tb_req_ingress failed");
    end
    $finish;
  end

endmodule
