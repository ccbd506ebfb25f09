// GCM testbench vectors

package tb_gcm_pkg;

  class gcm_install;
    int unsigned         suite;
    int unsigned         slot;
    bit                  mid_traffic;
    logic        [255:0] key;
    logic        [ 31:0] ssci;
    logic        [ 95:0] salt;
    logic        [127:0] h;
    logic        [127:0] h2;
  endclass

  class gcm_frame;
    int unsigned         index;
    int unsigned         suite;
    int unsigned         slot;
    int unsigned         dir;
    int unsigned         aad_len;
    int unsigned         text_len;
    logic        [ 63:0] sci;
    logic        [ 63:0] pn;
    logic        [127:0] ej0;
    logic        [127:0] tag;
    logic        [127:0] aad_blocks      [$];
    logic        [127:0] text_blocks     [$];
    logic        [127:0] ks_blocks       [$];

    // Filled in while the frame runs
    longint              release_cycle;
    longint              start_cycle;
    longint              first_gh_cycle;
    longint              last_gh_cycle;
    longint              j0_accept_cycle;
    longint              tag_cycle;
    longint              ks_return_cycle [$];
    bit                  ctx;

    function new();
      clear_run();
    endfunction

    function void clear_run();
      release_cycle = 0;
      start_cycle = -1;
      first_gh_cycle = -1;
      last_gh_cycle = -1;
      j0_accept_cycle = -1;
      tag_cycle = -1;
      ks_return_cycle.delete();
    endfunction

    function int unsigned gh_blocks();
      return aad_blocks.size() + text_blocks.size();
    endfunction

    function int unsigned ks_count();
      return ks_blocks.size() + 1;
    endfunction
  endclass

  // Read a vector file written by gen_gcm_vectors.py
  function automatic int read_vectors(input string path, ref gcm_install installs[$],
                                      ref gcm_frame frames[$]);
    int       fd;
    string    line;
    string    kind;
    gcm_frame frame;
    int       count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    count = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") begin
        continue;
      end
      void'($sscanf(line, "%s", kind));
      if (kind == "I" || kind == "M") begin
        gcm_install inst;
        inst = new();
        inst.mid_traffic = (kind == "M");
        if ($sscanf(
                line,
                "%s %d %d %h %h %h %h %h",
                kind,
                inst.suite,
                inst.slot,
                inst.key,
                inst.ssci,
                inst.salt,
                inst.h,
                inst.h2
            ) != 8) begin
          $fatal(1, "bad install line: %s", line);
        end
        installs.push_back(inst);
      end else if (kind == "V") begin
        frame = new();
        frame.index = frames.size();
        if ($sscanf(
                line,
                "%s %d %d %d %d %d",
                kind,
                frame.suite,
                frame.slot,
                frame.dir,
                frame.aad_len,
                frame.text_len
            ) != 6) begin
          $fatal(1, "bad frame line: %s", line);
        end
        frames.push_back(frame);
        count++;
      end else if (kind == "X") begin
        if ($sscanf(
                line, "%s %h %h %h %h", kind, frame.sci, frame.pn, frame.ej0, frame.tag
            ) != 5) begin
          $fatal(1, "bad frame fields: %s", line);
        end
      end else if (kind == "A" || kind == "C" || kind == "S") begin
        logic [127:0] block;
        if ($sscanf(line, "%s %h", kind, block) != 2) begin
          $fatal(1, "bad block line: %s", line);
        end
        if (kind == "A") begin
          frame.aad_blocks.push_back(block);
        end else if (kind == "C") begin
          frame.text_blocks.push_back(block);
        end else begin
          frame.ks_blocks.push_back(block);
        end
      end else if (kind != "END") begin
        $fatal(1, "unknown line: %s", line);
      end
    end
    $fclose(fd);
    return count;
  endfunction

endpackage
