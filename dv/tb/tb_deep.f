-F ../../rtl/tb_deep.f
-F ../checkers/checkers.f
-F tb_files.f
-F ../model/model.f
