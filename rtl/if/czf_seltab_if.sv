// Selection table from the register block.
interface czf_seltab_if;
  import czf_pkg::*;

  sel_table_t entries;  // stable while a selection job is queued or running

  modport regs(output entries);
  modport jobctl(input entries);
  modport sel(input entries);

endinterface
