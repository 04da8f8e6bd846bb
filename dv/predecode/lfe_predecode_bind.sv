bind lfe_predecode lfe_predecode_chk u_predecode_chk (.*);
