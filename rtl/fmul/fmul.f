// fmul
