// Beat reads from the data buffer, data four cycles after the address
interface utm_data_rd_if;
  import utm_pkg::*;

  logic en;
  logic [DataAddrWidth-1:0] addr;
  logic [DataWidth-1:0] data;

  modport reader(output en, addr, input data);
  modport ram(input en, addr, output data);
endinterface
