rtl/col_reader/mhj_col_reader_fetch.sv
rtl/col_reader/mhj_col_reader_buffer.sv
rtl/col_reader/mhj_col_reader_bitmap.sv
rtl/col_reader/mhj_col_reader_credit.sv
rtl/col_reader/mhj_col_reader_assembler.sv
rtl/col_reader/mhj_col_reader.sv
