// Beat writes into the data buffer
interface utm_data_wr_if;
  import utm_pkg::*;

  logic en;
  logic [DataAddrWidth-1:0] addr;
  logic [DataWidth-1:0] data;

  modport writer(output en, addr, data);
  modport ram(input en, addr, data);
endinterface
