`verilator_config

// Tasks of the testbench stay out of line. Inlined, the whole test sequence becomes one
// C++ coroutine of some 190,000 lines that the compiler takes most of an hour over.
// Note that this Verilator takes "inline" with -task as the request to keep the task out
// of line, and refuses "no_inline" with -task as unsupported.
inline -module "tb_top" -task "*"

// Out-of-line tasks reach the module's variables through the model's symbol table, which
// simulates correctly, but Verilator still reports each such reference as IMPURE
lint_off -rule IMPURE -file "*dv/tb/*"
