-F ../../rtl/tb_quad.f
-F ../checkers/checkers.f
-F tb_files.f
-F ../model/model.f
