rtl/seq/ywm_seq_fetch.sv
rtl/seq/ywm_seq_opbuf.sv
rtl/seq/ywm_seq_issue.sv
rtl/seq/ywm_seq.sv
