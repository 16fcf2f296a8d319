-F ../../rtl/tb_tran.f
-F ../checkers/checkers.f
-F tb_files.f
-F ../model/model.f
