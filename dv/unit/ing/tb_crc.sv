// ============================================================================
// tb_crc.sv : CRC step testbench, file-driven
// ============================================================================

`timescale 1ns / 1ps

module tb_crc;

  // Each input line is "V crc_in data" for one step from a given register, or
  // "W data last" to fold a packet word by word from 0xFFFFFFFF. The inverted
  // register is written out after the last word of a packet.
  reg     [31:0] crc_in;
  reg     [31:0] data;
  wire    [31:0] crc_out;
  reg     [31:0] chain;
  integer        fin;
  integer        fout;
  integer        fields;
  integer        lines;
  reg     [ 7:0] tag;
  reg     [31:0] a;
  reg     [31:0] b;
  string         vec_path;
  string         out_path;

  mbt_crc32_step dut (
      .crc_in (crc_in),
      .data   (data),
      .crc_out(crc_out)
  );

  initial begin
    if (!$value$plusargs("vec=%s", vec_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("FAIL missing +vec= or +out=");
      $finish;
    end
    fin   = $fopen(vec_path, "r");
    fout  = $fopen(out_path, "w");
    chain = 32'hFFFFFFFF;
    lines = 0;
    while (!$feof(
        fin
    )) begin
      fields = $fscanf(fin, "%c %h %h\n", tag, a, b);
      if (fields != 3) begin
        break;
      end
      if (tag == "V") begin
        crc_in = a;
        data   = b;
        #1;
        $fwrite(fout, "V %08x\n", crc_out);
      end else begin
        crc_in = chain;
        data   = a;
        #1;
        chain = crc_out;
        if (b[0]) begin
          $fwrite(fout, "P %08x\n", ~chain);
          chain = 32'hFFFFFFFF;
        end
      end
      lines = lines + 1;
      if (lines > 1000000) begin
        $display("FAIL watchdog: too many vectors");
        $finish;
      end
    end
    $fclose(fout);
    $display("SIM_DONE %0d vectors", lines);
    $finish;
  end

endmodule
