rtl/fetch/lug_fetch_issue.sv
rtl/fetch/lug_fetch_rdata.sv
rtl/fetch/lug_fetch_pbuf.sv
rtl/fetch/lug_fetch.sv
