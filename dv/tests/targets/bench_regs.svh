task automatic write_checked(input logic [11:0] addr, input logic [31:0] data);
  logic [1:0] resp;
  u_harness.u_axil.write(addr, data, resp);
  if (resp !== RESP_OKAY)
    fail($sformatf("write 0x%03h = 0x%08h: response %0d", addr, data, resp));
endtask

task automatic read_checked(input logic [11:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  u_harness.u_axil.read(addr, data, resp);
  if (resp !== RESP_OKAY) fail($sformatf("read 0x%03h: response %0d", addr, resp));
endtask

task automatic read_counter(input int index, output longint value);
  logic [31:0] data;
  read_checked(REG_CNT_BASE + 12'(4 * index), data);
  value = longint'(data);
endtask

task automatic read_beam_counter(input int beam, input int index, output longint value);
  logic [31:0] data;
  read_checked(REG_BEAM_CNT_BASE + 12'(BEAM_CNT_STRIDE * beam + 4 * index), data);
  value = longint'(data);
endtask
