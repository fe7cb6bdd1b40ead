// reference aes and tag of the top-level testbench
package smie_search_tb_pkg;
  `include "smie_tb_aes.svh"
endpackage
