// Sparse byte memory shared by the L2 model and the page walker model.
package cfe_tb_mem_pkg;

  typedef logic [63:0] mem_addr_t;

  // Bytes never loaded or written read as zero
  logic [7:0] mem[mem_addr_t];

  function automatic void mem_clear();
    mem.delete();
  endfunction

  function automatic bit mem_present(input mem_addr_t addr);
    return mem.exists(addr) != 0;
  endfunction

  function automatic logic [7:0] mem_read8(input mem_addr_t addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  // Little-endian read of size bytes (1 to 8)
  function automatic logic [63:0] mem_read(input mem_addr_t addr, input int unsigned size);
    logic [63:0] data = '0;
    for (int unsigned i = 0; i < size && i < 8; i++)
    data[8*i+:8] = mem_read8(addr + mem_addr_t'(i));
    return data;
  endfunction

  function automatic logic [63:0] mem_read64(input mem_addr_t addr);
    return mem_read(addr, 8);
  endfunction

  // One 32-byte beat at the aligned window holding addr
  function automatic logic [255:0] mem_read256(input mem_addr_t addr);
    logic [255:0] data;
    mem_addr_t base = {addr[63:5], 5'd0};
    for (int unsigned i = 0; i < 32; i++) data[8*i+:8] = mem_read8(base + mem_addr_t'(i));
    return data;
  endfunction

  function automatic void mem_write8(input mem_addr_t addr, input logic [7:0] data);
    mem[addr] = data;
  endfunction

  // Little-endian write of size bytes (1 to 8)
  function automatic void mem_write(input mem_addr_t addr, input logic [63:0] data,
                                    input int unsigned size);
    for (int unsigned i = 0; i < size && i < 8; i++) mem[addr+mem_addr_t'(i)] = data[8*i+:8];
  endfunction

  // Byte-wide $readmemh image: "@ADDR" sets the byte address, every other token is one
  // byte. Returns the number of bytes loaded and stops the run when the file is missing.
  function automatic int mem_load_hex(input string path);
    int fd;
    int count = 0;
    string token;
    mem_addr_t addr = '0;
    logic [63:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "mem_load_hex: cannot open %s", path);
      return -1;
    end
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.len() == 0) continue;
      if (token[0] == "@") begin
        token = token.substr(1, token.len() - 1);
        void'($sscanf(token, "%h", value));
        addr = value;
      end else if (token.len() >= 2 && token[0] == "/" && token[1] == "/") begin
        void'($fgets(token, fd));
      end else begin
        void'($sscanf(token, "%h", value));
        mem[addr] = value[7:0];
        addr++;
        count++;
      end
    end
    $fclose(fd);
    return count;
  endfunction

endpackage
