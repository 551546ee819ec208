rtl/issue/ooe_issue_matrix_checker.sv
rtl/issue/ooe_issue_queue_checker.sv
rtl/issue/ooe_issue_release_checker.sv
rtl/issue/ooe_scoreboard_checker.sv
