// Word-oriented transparent programs: select 14 and select 12's verify reads on tb_tran, tb_deep
// and tb_mix, against the model
