rtl/sva/dir_pipe_sva.sv
