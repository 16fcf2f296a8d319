-F ../../rtl/tb_one.f
-F ../checkers/checkers.f
-F tb_files.f
-F ../model/model.f
