-F ../../rtl/tb_rom.f
-F ../checkers/checkers.f
-F tb_files.f
-F ../model/model.f
