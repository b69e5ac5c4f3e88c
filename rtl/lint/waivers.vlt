`verilator_config
/* Every module includes the shared localparam files and uses only some of their names.
   Verilator attributes these warnings to the including module, so a per-file waiver
   does not reach them. No module parameter is unused (checked without this waiver). */
lint_off -rule UNUSEDPARAM
/* The AXI protection bits carry no meaning for this slave */
lint_off -rule UNUSEDSIGNAL -file "*rtl/kap_bbp.v" -match "*s_axil_*prot*"
