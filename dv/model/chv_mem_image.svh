// =============================================================================
// chv_mem_image.svh : flat 64 KiB byte memory image
// =============================================================================

class chv_mem_image;

  localparam int unsigned SIZE      = 32'h0001_0000;
  localparam int unsigned ADDR_MASK = SIZE - 1;

  byte unsigned bytes[SIZE];

  function byte unsigned read8(int unsigned addr);
    return bytes[addr & ADDR_MASK];
  endfunction

  function void write8(int unsigned addr, byte unsigned data);
    bytes[addr & ADDR_MASK] = data;
  endfunction

  function int unsigned read32(int unsigned addr);
    int unsigned value = 0;
    for (int k = 3; k >= 0; k--) begin
      value = (value << 8) | int'(read8(addr + k));
    end
    return value;
  endfunction

  function void write32(int unsigned addr, int unsigned data);
    for (int k = 0; k < 4; k++) begin
      write8(addr + k, byte'(data >> (8 * k)));
    end
  endfunction

  // ===========================================================================
  // objcopy -O verilog reader
  // ===========================================================================

  function void load_hex(string path);
    int          fd;
    string       line;
    int unsigned addr = 0;
    int unsigned value;
    int          digits;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("chv_mem_image: cannot open %s", path);
      return;
    end

    while ($fgets(line, fd) > 0) begin
      if (line.len() > 0 && line.getc(0) == "@") begin
        void'($sscanf(line.substr(1, line.len() - 1), "%h", addr));
        continue;
      end

      value  = 0;
      digits = 0;
      for (int k = 0; k <= line.len(); k++) begin
        byte character = (k < line.len()) ? line.getc(k) : 8'h20;
        int  nibble    = hex_value(character);
        if (nibble >= 0) begin
          value = (value << 4) | nibble;
          digits++;
        end else if (digits > 0) begin
          write8(addr, byte'(value));
          addr++;
          value  = 0;
          digits = 0;
        end
      end
    end
    $fclose(fd);
  endfunction

  static function int hex_value(byte character);
    int code = int'(character);
    if (code >= "0" && code <= "9") return code - "0";
    if (code >= "a" && code <= "f") return code - "a" + 10;
    if (code >= "A" && code <= "F") return code - "A" + 10;
    return -1;
  endfunction

  function chv_mem_image clone();
    chv_mem_image copy = new();
    copy.bytes = bytes;
    return copy;
  endfunction

endclass
