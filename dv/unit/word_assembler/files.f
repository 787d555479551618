rtl/dmp_pkg.sv
rtl/dmp_asm_lost.sv
rtl/dmp_word_assembler.sv
dv/unit/word_assembler/tb_word_assembler.sv
