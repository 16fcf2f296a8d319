-F ../../rtl/tb_pair.f
-F ../checkers/checkers.f
-F tb_files.f
-F ../model/model.f
