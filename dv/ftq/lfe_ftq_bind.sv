bind lfe_ftq lfe_ftq_chk u_ftq_chk (.*);
