// Plays an fe stream file into the fe port, one line per fe_clk
module bk_player #(
    parameter string DEFAULT_FILE = "fe_stream.hex"
) (
    input  logic        fe_clk,
    input  logic        start,
    output logic        fe_valid,
    output logic [31:0] fe_data,
    output logic        busy,
    output logic [31:0] line_count
);

  string file_name;
  int file;
  int fields;
  logic start_seen;
  logic line_valid;
  logic [31:0] line_data;

  initial begin
    if (!$value$plusargs("fe_stream=%s", file_name)) file_name = DEFAULT_FILE;
    file = 0;
    busy = 1'b0;
    start_seen = 1'b0;
    fe_valid = 1'b0;
    fe_data = '0;
    line_count = '0;
  end

  // A rising start reopens the file, so one simulation can play several streams
  always @(posedge fe_clk) begin
    start_seen <= start;
    if (start && !start_seen) begin
      if (file != 0) $fclose(file);
      file = $fopen(file_name, "r");
      if (file == 0) $fatal(1, "bk_player: cannot open %s", file_name);
      busy <= 1'b1;
      line_count <= '0;
    end

    if (busy) begin
      fields = $fscanf(file, "%h %h\n", line_valid, line_data);
      if (fields == 2) begin
        fe_valid <= line_valid;
        fe_data <= line_data;
        line_count <= line_count + 1;
      end else begin
        if (fields != -1 && !$feof(file)) begin
          $fatal(1, "bk_player: bad line %0d in %s", line_count + 1, file_name);
        end
        $fclose(file);
        file = 0;
        busy <= 1'b0;
        fe_valid <= 1'b0;
        fe_data <= '0;
      end
    end else begin
      fe_valid <= 1'b0;
      fe_data  <= '0;
    end
  end

endmodule
