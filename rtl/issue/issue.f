rtl/common/ooe_ram_multiport.v
rtl/issue/ooe_issue_matrix.v
rtl/issue/ooe_issue_queue.v
rtl/issue/ooe_issue_release.v
rtl/issue/ooe_scoreboard.v
