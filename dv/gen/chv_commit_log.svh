// =============================================================================
// chv_commit_log.svh : per-instruction commit log of the testbench
// =============================================================================

class chv_commit_log;

  protected int fd;

  // The start image goes next to the log, so the same program can be rerun
  // elsewhere from exactly the memory this run began with.
  function new(string path, chv_mem_image mem);
    save_image(mem, {path, ".hex"});
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $error("chv_commit_log: cannot open %s", path);
    end
  endfunction

  // objcopy -O verilog layout, 16 bytes a line
  static function void save_image(chv_mem_image mem, string image_path);
    int image_fd = $fopen(image_path, "w");
    if (image_fd == 0) begin
      $error("chv_commit_log: cannot open %s", image_path);
      return;
    end
    $fwrite(image_fd, "@00000000\n");
    for (int unsigned addr = 0; addr < 32'h0001_0000; addr += 16) begin
      for (int unsigned k = 0; k < 16; k++) begin
        $fwrite(image_fd, "%02X%s", mem.read8(addr + k), (k == 15) ? "\n" : " ");
      end
    end
    $fclose(image_fd);
  endfunction

  // ===========================================================================
  // Commits
  // ===========================================================================

  function void scalar(int unsigned pc, bit [31:0] instr, int unsigned rd, bit [31:0] value);
    if (fd == 0) return;
    $fwrite(fd, "%08h %08h", pc, instr);
    if (rd != 0) $fwrite(fd, " x%0d=%08h", rd, value);
    $fwrite(fd, "\n");
  endfunction

  function void scalar_store(int unsigned pc, bit [31:0] instr, int unsigned addr, int unsigned size,
                             bit [31:0] data);
    if (fd == 0) return;
    $fwrite(fd, "%08h %08h", pc, instr);
    for (int unsigned k = 0; k < size; k++) begin
      $fwrite(fd, " m%08h=%02h", addr + k, data[8*k+:8]);
    end
    $fwrite(fd, "\n");
  endfunction

  // Called after model.execute() of an acknowledged instruction
  function void vector(int unsigned pc, bit [31:0] instr, chv_ref_model model, chv_ref_outcome_t outcome);
    int unsigned rd = 32'(instr[11:7]);

    if (fd == 0 || outcome.trap) return;
    $fwrite(fd, "%08h %08h", pc, instr);
    if (outcome.has_result && rd != 0 && instr[6:0] inside {7'h57, 7'h73}) begin
      $fwrite(fd, " x%0d=%08h", rd, outcome.result);
    end
    foreach (model.last_vregs[k]) begin
      $fwrite(fd, " v%0d=%032h", model.last_vregs[k], model.vreg[model.last_vregs[k]]);
    end
    foreach (model.last_mem_addr[k]) begin
      $fwrite(fd, " m%08h=%02h", model.last_mem_addr[k], model.last_mem_data[k]);
    end
    $fwrite(fd, " vl=%0h vtype=%0h vstart=%0h vxrm=%0h vxsat=%0h\n", model.vl, model.vtype, model.vstart,
            model.vxrm, model.vxsat);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

endclass
