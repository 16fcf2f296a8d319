-F ../../rtl/tb_ecc.f
-F ../checkers/checkers.f
-F tb_files.f
-F ../model/model.f
